// Miss engine unit testbench

module zf_miss_tb;
  import zf_pkg::*;

  localparam int unsigned LATENCY = 24;
  localparam int unsigned RATE_LATENCY = 58;
  localparam int unsigned BLOCK_W = BLOCK_BYTES * 8;

  typedef logic [BLOCK_W-1:0] block_data_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Tag pipeline side
  logic tag_query_valid;
  zf_mshr_query_t tag_query;
  logic tag_query_resp_valid;
  zf_mshr_match_t tag_query_resp;
  logic tag_open_valid;
  logic tag_open_ready;
  zf_mshr_open_t tag_open;
  logic tag_open_resp_valid;
  logic tag_open_resp_ready;
  zf_mshr_open_resp_t tag_open_resp;
  logic tag_block_data_valid;
  logic tag_block_data_ready;
  zf_fill_beat_t tag_block_data;
  logic tag_install_valid;
  logic tag_install_ready;
  zf_install_t tag_install;
  logic tag_install_resp_valid;
  logic tag_install_resp_ready;
  zf_install_resp_t tag_install_resp;

  // Upstream port side
  logic up_wbuf_req_valid;
  logic up_wbuf_req_ready;
  zf_wbuf_req_t up_wbuf_req;
  logic up_wbuf_data_valid;
  logic up_wbuf_data_ready;
  zf_wbuf_data_t up_wbuf_data;
  logic up_fill_valid;
  logic up_fill_ready;
  zf_rbuf_beat_t up_fill;
  logic up_target_done_valid;
  logic up_target_done_ready;
  zf_target_done_t up_target_done;
  zf_wake_t up_wake;

  // Allocator and data ports
  logic alloc_reserve_valid;
  logic alloc_reserve_ready;
  zf_reserve_t alloc_reserve;
  logic alloc_grant_valid;
  logic alloc_grant_ready;
  zf_grant_t alloc_grant;
  logic alloc_free_valid;
  logic alloc_free_ready;
  zf_seg_free_t alloc_free;
  logic b_cmd_valid;
  logic b_cmd_ready;
  zf_data_cmd_t b_cmd;
  logic b_rsp_valid;
  logic b_rsp_ready;
  zf_data_rsp_t b_rsp;
  logic d_cmd_valid;
  logic d_cmd_ready;
  zf_data_cmd_t d_cmd;
  logic d_rsp_valid;
  logic d_rsp_ready;
  zf_data_rsp_t d_rsp;

  // Control
  zf_cfg_t cfg;
  zf_ctrl_cmd_t ctrl_cmd;
  zf_unit_status_t status;
  zf_count_steps_t count;
  logic errlog_valid;
  logic errlog_ready;
  zf_err_event_t errlog;
  logic install_wake;
  logic mshr_free_valid;
  zf_mshr_idx_t mshr_free;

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
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [DOWN_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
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
  logic m_axi_arready;
  logic [DOWN_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic xfer_req_valid;
  logic xfer_req_ready;
  zf_xfer_req_t xfer_req;
  logic xfer_wdata_valid;
  logic xfer_wdata_ready;
  zf_xfer_wdata_t xfer_wdata;
  logic xfer_rdata_valid;
  logic xfer_rdata_ready;
  zf_xfer_rdata_t xfer_rdata;
  logic xfer_wresp_valid;
  logic xfer_wresp_ready;
  zf_xfer_wresp_t xfer_wresp;

  zf_miss_lint_top u_dut (.*);

  assign cfg = '0;
  assign ctrl_cmd = '0;
  logic init_done = 1'b1;

  // Random back-pressure, switched off for the directed cases
  int unsigned pressure = 0;
  function automatic logic ready_roll();
    return ($urandom_range(99) >= pressure);
  endfunction

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  task automatic check(input bit ok, input string name);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s%s", VARIANT == VARIANT_U ? "u_" : "", name);
    end
  endtask

  // DRAM model: flat block memory, fixed latency, optional held write responses
  block_data_t dram[zf_block_addr_t];
  bit fail_block[zf_block_addr_t];
  bit fail_write[zf_block_addr_t];
  bit hold_b = 1'b0;
  bit hold_req = 1'b0;
  bit hold_w = 1'b0;
  int unsigned latency = LATENCY;
  int unsigned reads_seen[zf_block_addr_t];
  int unsigned writes_seen[zf_block_addr_t];
  typedef struct {
    logic [DOWN_ID_W-1:0] id;
    zf_block_addr_t block;
    longint due;
  } burst_t;
  burst_t ar_queue[$];
  burst_t aw_queue[$];
  burst_t b_queue[$];
  block_data_t w_data;
  block_data_t w_bursts[$];
  int unsigned w_beat = 0;
  int unsigned r_beat = 0;
  longint cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic block_data_t dram_read(zf_block_addr_t block);
    if (dram.exists(block)) return dram[block];
    return {8{block[15:0], 16'hd0d0, cycle[31:0] & 32'h0, block[31:0], 64'h0123_4567_89ab_cdef}};
  endfunction

  initial begin
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_rvalid  = 1'b0;
    m_axi_bvalid  = 1'b0;
  end

  always @(posedge clk) begin
    burst_t burst;
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
      ar_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      w_bursts.delete();
      r_beat = 0;
      w_beat = 0;
    end else begin
      // Addresses
      if (m_axi_arvalid && m_axi_arready) begin
        burst.id = m_axi_arid;
        burst.block = addr_block(m_axi_araddr);
        burst.due = cycle + latency;
        ar_queue.push_back(burst);
        if (!reads_seen.exists(burst.block)) reads_seen[burst.block] = 0;
        reads_seen[burst.block]++;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst.id = m_axi_awid;
        burst.block = addr_block(m_axi_awaddr);
        burst.due = 0;
        aw_queue.push_back(burst);
        if (!writes_seen.exists(burst.block)) writes_seen[burst.block] = 0;
        writes_seen[burst.block]++;
      end

      // Write data, burst by burst in AW order. A burst may arrive before its AW.
      if (m_axi_wvalid && m_axi_wready) begin
        w_data[w_beat*SEG_W+:SEG_W] = m_axi_wdata;
        w_beat++;
        if (m_axi_wlast) begin
          w_bursts.push_back(w_data);
          w_beat = 0;
        end
      end
      if (aw_queue.size() != 0 && w_bursts.size() != 0) begin
        burst = aw_queue.pop_front();
        dram[burst.block] = w_bursts.pop_front();
        burst.due = cycle + latency;
        b_queue.push_back(burst);
      end

      // Read data, one burst at a time
      if (m_axi_rvalid && m_axi_rready) begin
        r_beat++;
        if (r_beat == SEGS_PER_BLOCK) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end
      end
      if (ar_queue.size() != 0 && ar_queue[0].due <= cycle) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= ar_queue[0].id;
        m_axi_rdata <= dram_read(ar_queue[0].block) [r_beat*SEG_W+:SEG_W];
        m_axi_rresp <= fail_block.exists(ar_queue[0].block) ? RESP_SLVERR : RESP_OKAY;
        m_axi_rlast <= r_beat == SEGS_PER_BLOCK - 1;
      end else begin
        m_axi_rvalid <= 1'b0;
      end

      // Write responses
      if (m_axi_bvalid && m_axi_bready) void'(b_queue.pop_front());
      if (b_queue.size() != 0 && b_queue[0].due <= cycle && !hold_b) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= b_queue[0].id;
        m_axi_bresp <= fail_write.exists(b_queue[0].block) ? RESP_SLVERR : RESP_OKAY;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
      m_axi_arready <= ready_roll() && !hold_req;
      m_axi_awready <= ready_roll() && !hold_req;
      m_axi_wready  <= ready_roll() && !hold_w;
    end
  end

  // Memory-side store model for variant U. It keeps every written image as it
  // was sent and answers a read with that image, or with the raw block from
  // dram when the block was never written.
  typedef struct {
    zf_size_t size;
    block_data_t image;
  } image_t;
  typedef struct {
    zf_xfer_req_t req;
    longint due;
    int unsigned beat;
  } xfer_job_t;
  image_t store[zf_block_addr_t];
  xfer_job_t read_jobs[$];
  xfer_job_t write_jobs[$];
  xfer_job_t wresp_jobs[$];
  block_data_t store_w_image;
  int unsigned store_w_beat = 0;
  int unsigned store_errors = 0;

  // Read answers of the two oldest jobs interleave beat by beat at random
  // while interleave_reads is set. The second may then start up to 8 cycles
  // early, so that two answers asked for a few cycles apart meet.
  bit interleave_reads = 1'b0;
  int unsigned read_shown = 0;

  function automatic image_t stored_image(input zf_block_addr_t block);
    image_t image;
    if (store.exists(block)) return store[block];
    image.size  = SIZE_RAW;
    image.image = dram_read(block);
    return image;
  endfunction

  function automatic int unsigned read_beats(input zf_size_t size);
    return (size == '0) ? 1 : int'(size);
  endfunction

  if (VARIANT == VARIANT_C) begin : g_no_store
    assign xfer_req_ready = 1'b0;
    assign xfer_wdata_ready = 1'b0;
    assign xfer_rdata_valid = 1'b0;
    assign xfer_rdata = '0;
    assign xfer_wresp_valid = 1'b0;
    assign xfer_wresp = '0;
  end else begin : g_store
    always @(posedge clk) begin
      xfer_job_t job;
      image_t image;
      if (!rst_n) begin
        xfer_req_ready   <= 1'b0;
        xfer_wdata_ready <= 1'b0;
        xfer_rdata_valid <= 1'b0;
        xfer_wresp_valid <= 1'b0;
        read_jobs.delete();
        write_jobs.delete();
        wresp_jobs.delete();
        store_w_beat = 0;
        read_shown   = 0;
      end else begin
        // Requests, a size-0 write carries no data
        if (xfer_req_valid && xfer_req_ready) begin
          job.req = xfer_req;
          job.due = cycle + latency;
          job.beat = 0;
          if (xfer_req.write) begin
            if (!writes_seen.exists(xfer_req.block)) writes_seen[xfer_req.block] = 0;
            writes_seen[xfer_req.block]++;
            if (xfer_req.size == '0) begin
              image.size = '0;
              image.image = '0;
              store[xfer_req.block] = image;
              wresp_jobs.push_back(job);
            end else begin
              write_jobs.push_back(job);
            end
          end else begin
            if (!reads_seen.exists(xfer_req.block)) reads_seen[xfer_req.block] = 0;
            reads_seen[xfer_req.block]++;
            read_jobs.push_back(job);
          end
        end

        // Write data, image by image in request order
        if (xfer_wdata_valid && xfer_wdata_ready) begin
          if (write_jobs.size() == 0) begin
            store_errors++;
          end else begin
            store_w_image[store_w_beat*SEG_W+:SEG_W] = xfer_wdata.data;
            store_w_beat++;
            if (xfer_wdata.last != (store_w_beat == int'(write_jobs[0].req.size))) store_errors++;
            if (xfer_wdata.last) begin
              job = write_jobs.pop_front();
              image.size = job.req.size;
              image.image = store_w_image;
              store[job.req.block] = image;
              job.due = cycle + latency;
              wresp_jobs.push_back(job);
              store_w_beat = 0;
            end
          end
        end

        // Read answers, one at a time unless interleaved. A beat that is
        // shown stays until it is taken.
        if (xfer_rdata_valid && xfer_rdata_ready) begin
          read_jobs[read_shown].beat++;
          if (read_jobs[read_shown].beat == read_beats(
                  stored_image(read_jobs[read_shown].req.block).size
              )) begin
            read_jobs.delete(read_shown);
          end
        end
        if (!xfer_rdata_valid || xfer_rdata_ready) begin
          read_shown = (interleave_reads && read_jobs.size() > 1 && read_jobs[0].due <= cycle &&
                        read_jobs[1].due <= cycle + 8 &&
                        $urandom_range(1) == 1) ? 1 : 0;
        end
        if (read_jobs.size() != 0 && read_jobs[read_shown].due <= cycle) begin
          job = read_jobs[read_shown];
          image = stored_image(job.req.block);
          xfer_rdata_valid <= 1'b1;
          xfer_rdata.id <= job.req.id;
          xfer_rdata.size <= image.size;
          xfer_rdata.seg <= zf_seg_idx_t'(job.beat);
          xfer_rdata.data <= (image.size == '0) ? '0 : image.image[job.beat*SEG_W+:SEG_W];
          xfer_rdata.last <= job.beat + 1 == read_beats(image.size);
          xfer_rdata.resp <= fail_block.exists(job.req.block) ? RESP_SLVERR : RESP_OKAY;
        end else begin
          xfer_rdata_valid <= 1'b0;
        end

        // Write responses
        if (xfer_wresp_valid && xfer_wresp_ready) void'(wresp_jobs.pop_front());
        if (wresp_jobs.size() != 0 && wresp_jobs[0].due <= cycle && !hold_b) begin
          xfer_wresp_valid <= 1'b1;
          xfer_wresp.id <= wresp_jobs[0].req.id;
          xfer_wresp.resp <= fail_write.exists(wresp_jobs[0].req.block) ? RESP_SLVERR : RESP_OKAY;
        end else begin
          xfer_wresp_valid <= 1'b0;
        end
        xfer_req_ready   <= ready_roll() && !hold_req;
        xfer_wdata_ready <= ready_roll() && !hold_w;
      end
    end
  end

  // Transfer requests that wait, and waits with a fill and a write-back ready
  int unsigned req_waits = 0;
  int unsigned both_waits = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_xfer.req_valid && !u_dut.u_xfer.req_ready) begin
      req_waits++;
      if (u_dut.u_miss.fill_req_valid && u_dut.u_miss.wb_req_valid) both_waits++;
    end
  end

  // Walker cycles in which a read and a write merge both want the fill
  // buffer's read port and the port is granted, by winner
  bit watch_turns = 1'b0;
  int unsigned contested_reads = 0;
  int unsigned contested_writes = 0;

  always @(posedge clk) begin
    if (rst_n && watch_turns && u_dut.u_miss.u_walk.read_want &&
        u_dut.u_miss.u_walk.write_want && u_dut.u_miss.u_walk.fb_rd_grant) begin
      if (u_dut.u_miss.u_walk.merge_start) contested_writes++;
      else contested_reads++;
    end
  end

  // Read misses answered ahead of their installs at most, as in the walker
  localparam int unsigned PACE_LIMIT = 5;

  // Fill installs that may be left behind the last answer, as in the engine
  localparam int unsigned INSTALL_WINDOW = (VARIANT == VARIANT_C) ? 4 : 0;

  // First reads of uninstalled fills started by the walker, stamped with
  // their MSHR, and cycles with more misses paced than the limit allows
  bit watch_first_reads = 1'b0;
  longint first_read_stamps[$];
  zf_mshr_idx_t first_read_mshrs[$];
  int unsigned pace_overruns = 0;

  always @(posedge clk) begin
    if (rst_n && watch_first_reads) begin
      if (u_dut.u_miss.u_walk.issue && u_dut.u_miss.u_walk.fb_rd_grant &&
          u_dut.u_miss.u_walk.target_walked[u_dut.u_miss.u_walk.read_pick] == '0 &&
          u_dut.u_miss.u_walk.fill_counted[u_dut.u_miss.u_walk.read_pick]) begin
        first_read_stamps.push_back(cycle);
        first_read_mshrs.push_back(u_dut.u_miss.u_walk.read_pick);
      end
      if (u_dut.u_miss.u_walk.paced_count > u_dut.u_miss.u_walk.pace_limit) pace_overruns++;
    end
  end

  // Gated clock edges and image buffer enables, counted while the idle case
  // watches
  bit watch_idle = 1'b0;
  int unsigned gated_edges = 0;
  int unsigned codec_edges = 0;
  int unsigned image_enables = 0;

  always @(posedge u_dut.u_miss.u_walk.answer_clk) if (watch_idle) gated_edges++;
  always @(posedge u_dut.u_miss.u_walk.merge_clk) if (watch_idle) gated_edges++;
  always @(posedge u_dut.u_miss.u_install.data_clk) if (watch_idle) gated_edges++;
  always @(posedge u_dut.u_miss.u_wb.slot_clk) if (watch_idle) gated_edges++;

  if (VARIANT == VARIANT_U) begin : g_codec_watch
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      always @(posedge u_dut.u_miss.u_wb.u_codec.g_compress.hold_clk[lane]) begin
        if (watch_idle) codec_edges++;
      end
    end

    always @(posedge clk) begin
      if (watch_idle && (u_dut.u_miss.u_wb.image_wr_en || u_dut.u_miss.u_wb.image_rd_en)) begin
        image_enables++;
      end
    end
  end

  // Fill decompressor commands that wait at the transfer port, and commands
  // that change or drop before they are taken
  int unsigned fill_cmd_waits = 0;
  int unsigned fill_cmd_changes = 0;

  if (VARIANT == VARIANT_U) begin : g_fill_watch
    logic                      waited_q;
    logic [SIZE_W+MSHR_W:0]    held_q;
    logic [SIZE_W+MSHR_W:0]    command;
    logic                      command_valid;
    logic                      command_ready;

    assign command_valid = u_dut.u_miss.u_fill.g_compressed.u_fill_decompressor.cmd_valid;
    assign command_ready = u_dut.u_miss.u_fill.g_compressed.u_fill_decompressor.cmd_ready;
    assign command = {
      u_dut.u_miss.u_fill.g_compressed.u_fill_decompressor.cmd_size,
      u_dut.u_miss.u_fill.g_compressed.u_fill_decompressor.cmd_sector,
      u_dut.u_miss.u_fill.g_compressed.u_fill_decompressor.cmd_tag
    };

    always @(posedge clk) begin
      if (!rst_n) begin
        waited_q <= 1'b0;
      end else begin
        if (waited_q && !(command_valid && command == held_q)) fill_cmd_changes++;
        if (command_valid && !command_ready) fill_cmd_waits++;
        waited_q <= command_valid && !command_ready;
      end
      held_q <= command;
    end
  end

  // Last beats of read answers, first answer beats upstream and install
  // requests, stamped, and read beats whose ID differs from an unfinished answer's
  longint last_beat_stamp = 0;
  longint answer_stamp[REQ_ENTRIES];
  longint install_stamp[zf_block_addr_t];
  int unsigned interleaved_beats = 0;
  bit read_open = 1'b0;
  zf_xfer_id_t read_open_id;

  always @(posedge clk) begin
    if (rst_n && xfer_rdata_valid && xfer_rdata_ready) begin
      if (read_open && xfer_rdata.id != read_open_id) interleaved_beats++;
      read_open = !xfer_rdata.last;
      read_open_id = xfer_rdata.id;
      if (xfer_rdata.last) last_beat_stamp = cycle;
    end
    if (rst_n && up_fill_valid && up_fill_ready && up_fill.beat == '0) begin
      answer_stamp[up_fill.req] = cycle;
    end
    if (rst_n && tag_install_valid && tag_install_ready) install_stamp[tag_install.block] = cycle;
  end

  // Write data beats at the transfer interface, stamped during the rate cases
  bit stamp_w = 1'b0;
  longint w_stamps[$];

  always @(posedge clk) begin
    if (rst_n && stamp_w && u_dut.u_xfer.wdata_valid && u_dut.u_xfer.wdata_ready) begin
      w_stamps.push_back(cycle);
    end
  end

  // Segment memory behind ports B and D
  zf_seg_data_t seg_mem[zf_seg_ptr_t];
  bit seg_damaged[zf_seg_ptr_t];
  zf_data_rsp_t b_queue_rsp[$];
  zf_data_rsp_t d_queue_rsp[$];
  int unsigned b_writes = 0;
  bit hold_port_b = 1'b0;
  bit stamp_b = 1'b0;
  longint b_stamps[$];

  always @(posedge clk) begin
    zf_data_rsp_t rsp;
    if (!rst_n) begin
      b_rsp_valid <= 1'b0;
      d_rsp_valid <= 1'b0;
      b_cmd_ready <= 1'b0;
      d_cmd_ready <= 1'b0;
      b_queue_rsp.delete();
      d_queue_rsp.delete();
    end else begin
      if (b_cmd_valid && b_cmd_ready) begin
        seg_mem[b_cmd.ptr] = b_cmd.data;
        seg_damaged[b_cmd.ptr] = 1'b0;
        b_writes++;
        if (stamp_b) b_stamps.push_back(cycle);
        rsp = '0;
        rsp.write = 1'b1;
        rsp.id = b_cmd.id;
        b_queue_rsp.push_back(rsp);
      end
      if (d_cmd_valid && d_cmd_ready) begin
        rsp = '0;
        rsp.data = seg_mem.exists(d_cmd.ptr) ? seg_mem[d_cmd.ptr] : '0;
        rsp.uncorrectable = (seg_damaged.exists(d_cmd.ptr) && seg_damaged[d_cmd.ptr]) ? 4'b0010 :
            '0;
        rsp.id = d_cmd.id;
        d_queue_rsp.push_back(rsp);
      end
      if (b_rsp_valid && b_rsp_ready) void'(b_queue_rsp.pop_front());
      if (d_rsp_valid && d_rsp_ready) void'(d_queue_rsp.pop_front());
      b_rsp_valid <= b_queue_rsp.size() != 0;
      if (b_queue_rsp.size() != 0) b_rsp <= b_queue_rsp[0];
      d_rsp_valid <= d_queue_rsp.size() != 0;
      if (d_queue_rsp.size() != 0) d_rsp <= d_queue_rsp[0];
      b_cmd_ready <= ready_roll() && !hold_port_b;
      d_cmd_ready <= ready_roll();
    end
  end

  // Allocator: grants four fresh segments after a short delay, or in the
  // three-cycle round trip of the real allocator when fast_grants is set.
  // While no_segments is set it has none to give, as the real allocator
  // when reclaim lags: a request with a hold waits, one without is refused.
  int unsigned next_seg = 16;
  int unsigned grant_delay = 0;
  bit resv_open = 1'b0;
  bit resv_hold = 1'b0;
  bit hold_grants = 1'b0;
  bit fast_grants = 1'b0;
  bit no_segments = 1'b0;
  int unsigned refusals = 0;
  int unsigned no_hold_asks = 0;
  zf_seg_free_t frees[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_grant_valid   <= 1'b0;
      alloc_reserve_ready <= 1'b0;
      grant_delay = 0;
      resv_open   = 1'b0;
      frees.delete();
    end else begin
      if (alloc_free_valid && alloc_free_ready) frees.push_back(alloc_free);
      if (alloc_grant_valid && alloc_grant_ready) begin
        alloc_grant_valid <= 1'b0;
        resv_open = 1'b0;
      end
      if (alloc_reserve_valid && alloc_reserve_ready) begin
        resv_open   = 1'b1;
        resv_hold   = alloc_reserve.hold;
        grant_delay = fast_grants ? 1 : 3 + $urandom_range(4);
        if (!alloc_reserve.hold) no_hold_asks++;
      end else if (resv_open && !alloc_grant_valid && grant_delay != 0 && !hold_grants &&
                   !(no_segments && resv_hold)) begin
        grant_delay--;
        if (grant_delay == 0 && no_segments) begin
          alloc_grant_valid   <= 1'b1;
          alloc_grant.granted <= 1'b0;
          alloc_grant.count   <= '0;
          alloc_grant.ptrs    <= '0;
          refusals++;
        end else if (grant_delay == 0) begin
          alloc_grant_valid   <= 1'b1;
          alloc_grant.granted <= 1'b1;
          alloc_grant.count   <= alloc_reserve.count;
          for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
            alloc_grant.ptrs[k] <= zf_seg_ptr_t'(next_seg + k);
          end
          next_seg += SEGS_PER_BLOCK;
        end
      end
      alloc_reserve_ready <= !resv_open;
    end
  end
  // Segment releases, held back at random while free_pressure is set
  int unsigned free_pressure = 0;

  always @(posedge clk) begin
    if (!rst_n) alloc_free_ready <= 1'b0;
    else alloc_free_ready <= $urandom_range(99) >= free_pressure;
  end

  // Tag pipeline install answers, queued while hold_install_answers is set
  zf_install_t installs[$];
  bit replay_next = 1'b0;
  bit replay_all = 1'b0;
  bit hold_install_answers = 1'b0;
  int unsigned install_attempts = 0;
  zf_install_resp_t install_answers[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_install_ready <= 1'b0;
      tag_install_resp_valid <= 1'b0;
      installs.delete();
      install_answers.delete();
    end else begin
      if (tag_install_valid && tag_install_ready) begin
        zf_install_resp_t answer;
        install_attempts++;
        answer.mshr   = tag_install.mshr;
        answer.tag_id = tag_install.tag_id;
        if (replay_next || replay_all) begin
          answer.result = INSTALL_REPLAY;
          replay_next   = 1'b0;
        end else begin
          answer.result = INSTALL_DONE;
          installs.push_back(tag_install);
        end
        install_answers.push_back(answer);
      end
      if (tag_install_resp_valid && tag_install_resp_ready) void'(install_answers.pop_front());
      tag_install_resp_valid <= install_answers.size() != 0 && !hold_install_answers;
      if (install_answers.size() != 0) tag_install_resp <= install_answers[0];
      tag_install_ready <= ready_roll();
    end
  end

  // Upstream port: write buffer, read results and target answers
  zf_seg_data_t wbuf_data_mem[REQ_ENTRIES][SECTOR_SEGS];
  zf_seg_mask_t wbuf_strb_mem[REQ_ENTRIES][SECTOR_SEGS];
  zf_seg_data_t read_result[REQ_ENTRIES][SECTOR_SEGS];
  zf_resp_e done_resp[REQ_ENTRIES];
  bit done_seen[REQ_ENTRIES];
  zf_req_idx_t done_order[$];
  zf_wbuf_req_t wbuf_pending[$];
  bit hold_answers = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_wbuf_req_ready <= 1'b0;
      up_wbuf_data_valid <= 1'b0;
      up_fill_ready <= 1'b0;
      up_target_done_ready <= 1'b0;
      wbuf_pending.delete();
    end else begin
      if (up_wbuf_req_valid && up_wbuf_req_ready) wbuf_pending.push_back(up_wbuf_req);
      if (up_wbuf_data_valid && up_wbuf_data_ready) begin
        up_wbuf_data_valid <= 1'b0;
        void'(wbuf_pending.pop_front());
      end else if (!up_wbuf_data_valid && wbuf_pending.size() != 0 && ready_roll()) begin
        up_wbuf_data_valid <= 1'b1;
        up_wbuf_data.req   <= wbuf_pending[0].req;
        up_wbuf_data.beat  <= wbuf_pending[0].beat;
        up_wbuf_data.data  <= wbuf_data_mem[wbuf_pending[0].req][wbuf_pending[0].beat];
        up_wbuf_data.strb  <= wbuf_strb_mem[wbuf_pending[0].req][wbuf_pending[0].beat];
      end
      if (up_fill_valid && up_fill_ready) read_result[up_fill.req][up_fill.beat] = up_fill.data;
      if (up_target_done_valid && up_target_done_ready) begin
        done_resp[up_target_done.req] = up_target_done.resp;
        done_seen[up_target_done.req] = 1'b1;
        done_order.push_back(up_target_done.req);
      end
      up_wbuf_req_ready <= ready_roll();
      up_fill_ready <= ready_roll();
      up_target_done_ready <= ready_roll() && !hold_answers;
    end
  end

  // Cycles in which a port D answer or a segment release is still owed while
  // work left is low
  int unsigned unreported_work = 0;

  always @(negedge clk) begin
    if (rst_n && !status.work_left &&
        (d_queue_rsp.size() != 0 || d_rsp_valid || alloc_free_valid)) begin
      unreported_work++;
    end
  end

  // Error log
  zf_err_event_t errors[$];
  assign errlog_ready = 1'b1;
  always @(posedge clk) if (rst_n && errlog_valid) errors.push_back(errlog);

  // Stimulus helpers
  task automatic open_mshr(
      input zf_open_e kind, input zf_mshr_idx_t mshr, input zf_block_addr_t block,
      input zf_req_idx_t req, input zf_req_kind_e req_kind, input logic sector,
      input zf_tag_entry_t entry, input zf_seg_ptrs_t ptrs, output zf_mshr_open_resp_t resp);
    tag_open.kind = kind;
    tag_open.mshr = mshr;
    tag_open.block = block;
    tag_open.req = req;
    tag_open.req_kind = req_kind;
    tag_open.sector = sector;
    tag_open.tag_id = zf_tag_id_t'(req) + 1;
    tag_open.entry = entry;
    tag_open.ptrs = ptrs;
    tag_open_valid = 1'b1;
    @(posedge clk);
    while (!tag_open_ready) @(posedge clk);
    #0.1 tag_open_valid = 1'b0;
    while (!tag_open_resp_valid) @(posedge clk);
    resp = tag_open_resp;
    @(posedge clk);
    #0.1;
  endtask

  task automatic send_block(input zf_mshr_idx_t mshr, input block_data_t data, input logic error);
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
      tag_block_data_valid = 1'b1;
      tag_block_data.mshr  = mshr;
      tag_block_data.seg   = zf_seg_idx_t'(k);
      tag_block_data.data  = data[k*SEG_W+:SEG_W];
      tag_block_data.error = error;
      @(posedge clk);
      while (!tag_block_data_ready) @(posedge clk);
      #0.1;
    end
    tag_block_data_valid = 1'b0;
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic wait_done(input zf_req_idx_t req, input int unsigned limit);
    int unsigned n = 0;
    while (!done_seen[req] && n < limit) begin
      @(posedge clk);
      n++;
    end
    #0.1;
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned n = 0;
    while (!(status.drained) && n < limit) begin
      @(posedge clk);
      n++;
    end
    #0.1;
  endtask

  function automatic zf_tag_entry_t entry_of(input zf_block_addr_t block, input zf_size_t size,
                                             input logic dirty);
    zf_tag_entry_t entry;
    entry.tag = block_tag(block);
    entry.valid = 1'b1;
    entry.dirty = dirty;
    entry.size = size;
    entry.incompressible = 1'b0;
    return entry;
  endfunction

  function automatic block_data_t random_block();
    block_data_t data;
    for (int unsigned w = 0; w < BLOCK_WORDS; w++) data[w*32+:32] = $urandom();
    return data;
  endfunction

  // Blocks that compress to every size: random, all zero, a few words among
  // zeros, and runs of repeated words
  function automatic block_data_t shaped_block(input int unsigned shape);
    block_data_t data;
    logic [31:0] word;
    data = '0;
    case (shape % 4)
      0: data = random_block();
      1: data = '0;
      2:
      for (int unsigned k = 0; k < 4; k++) data[$urandom_range(BLOCK_WORDS-1)*32+:32] = $urandom();
      default: begin
        for (int unsigned w = 0; w < BLOCK_WORDS; w++) begin
          if (w % 8 == 0) word = $urandom();
          data[w*32+:32] = word;
        end
      end
    endcase
    return data;
  endfunction

  // Set the memory copy of a block, dropping any stored image
  function automatic void set_memory(input zf_block_addr_t block, input block_data_t data);
    dram[block] = data;
    store.delete(block);
  endfunction

  function automatic int unsigned write_count(input zf_block_addr_t block);
    return writes_seen.exists(block) ? writes_seen[block] : 0;
  endfunction

  function automatic block_data_t merge_write(input block_data_t data, input zf_req_idx_t req,
                                              input logic sector);
    for (int unsigned beat = 0; beat < SECTOR_SEGS; beat++) begin
      for (int unsigned b = 0; b < SEG_BYTES; b++) begin
        if (wbuf_strb_mem[req][beat][b]) begin
          data[(sector*2+beat)*SEG_W+8*b+:8] = wbuf_data_mem[req][beat][8*b+:8];
        end
      end
    end
    return data;
  endfunction

  function automatic logic [2*SEG_W-1:0] sector_of(input block_data_t data, input logic sector);
    return data[sector*2*SEG_W+:2*SEG_W];
  endfunction

  function automatic void set_write(input zf_req_idx_t req, input bit partial);
    for (int unsigned beat = 0; beat < SECTOR_SEGS; beat++) begin
      for (int unsigned w = 0; w < SEG_BYTES / 4; w++)
      wbuf_data_mem[req][beat][w*32+:32] = $urandom();
      wbuf_strb_mem[req][beat] = partial ? zf_seg_mask_t'({$urandom(), $urandom()}) : '1;
    end
  endfunction

  function automatic void clear_done(input zf_req_idx_t req);
    done_seen[req] = 1'b0;
    read_result[req][0] = 'x;
    read_result[req][1] = 'x;
  endfunction

  function automatic block_data_t seg_block(input zf_seg_ptrs_t ptrs);
    block_data_t data;
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
      data[k*SEG_W+:SEG_W] = seg_mem.exists(ptrs[k]) ? seg_mem[ptrs[k]] : '0;
    end
    return data;
  endfunction

  function automatic int find_install(input zf_block_addr_t block);
    for (int i = 0; i < installs.size(); i++) if (installs[i].block == block) return i;
    return -1;
  endfunction

  function automatic zf_seg_ptrs_t fresh_ptrs(input int unsigned base);
    zf_seg_ptrs_t ptrs;
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) ptrs[k] = zf_seg_ptr_t'(base + k);
    return ptrs;
  endfunction

  // Place a raw dirty block in the segment memory
  function automatic void place_block(input zf_seg_ptrs_t ptrs, input block_data_t data);
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) seg_mem[ptrs[k]] = data[k*SEG_W+:SEG_W];
  endfunction

  `include "zf_miss_tb_cases.svh"

  initial begin
    tag_query_valid = 1'b0;
    tag_query = '0;
    tag_open_valid = 1'b0;
    tag_open = '0;
    tag_open_resp_ready = 1'b1;
    tag_block_data_valid = 1'b0;
    tag_block_data = '0;
    install_wake = 1'b0;
    for (int r = 0; r < REQ_ENTRIES; r++) done_seen[r] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    // The adapter drops responses for its first 256 cycles
    wait_cycles(270);
    run_cases();
    $display("miss: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $display("FAIL: watchdog");
    $display("miss: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
