// Downstream AXI4 master with address-order tracking

module zf_mem_store_axi
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Read command; tracked reads are block reads
    input  logic                                rd_valid,
    output logic                                rd_ready,
    input  zf_down_cmd_t                        rd_cmd,
    input  zf_run_t                             rd_base,
    input  zf_run_t                             rd_end,
    input  zf_block_addr_t                      rd_block,
    // Write command with its beats; tracked writes take their own ID
    input  logic                                wr_valid,
    output logic                                wr_ready,
    input  zf_down_cmd_t                        wr_cmd,
    input  zf_seg_data_t   [SEGS_PER_BLOCK-1:0] wr_data,
    input  zf_run_t                             wr_base,
    input  zf_run_t                             wr_end,
    input  zf_block_addr_t                      wr_block,
    // Overlap with tracked transfers, one cycle after the check inputs
    input  zf_run_t                             check_base,
    input  zf_run_t                             check_end,
    input  logic                                check_write,
    output logic                                hazard,
    output logic                                tracked_any,
    // Block writes outstanding to blocks of one SMT line
    input  zf_line_num_t                        query_line,
    output logic                                line_busy,
    // Write fence over the block writes in flight
    input  logic                                fence_start,
    output logic                                fence_clear,
    // Metadata responses
    output logic                                meta_r_valid,
    output logic           [     DOWN_ID_W-1:0] meta_r_id,
    output zf_seg_data_t                        meta_r_data,
    output logic                                meta_r_error,
    output logic                                meta_r_decerr,
    output logic                                meta_b_valid,
    output logic           [     DOWN_ID_W-1:0] meta_b_id,
    output logic                                meta_b_error,
    output logic                                meta_b_decerr,
    // Block answers: read data from DRAM or local, write responses local
    output logic                                xfer_r_valid,
    input  logic                                xfer_r_ready,
    output zf_xfer_rdata_t                      xfer_r,
    output logic                                xfer_b_valid,
    input  logic                                xfer_b_ready,
    output zf_xfer_wresp_t                      xfer_b,
    input  logic                                local_r_valid,
    output logic                                local_r_ready,
    input  zf_xfer_rdata_t                      local_r,
    input  logic                                local_b_valid,
    output logic                                local_b_ready,
    input  zf_xfer_wresp_t                      local_b,
    // Failed block transfers
    output logic                                read_fail,
    output zf_addr_t                            read_fail_addr,
    output logic                                read_fail_decerr,
    output logic                                write_fail,
    output zf_addr_t                            write_fail_addr,
    output logic                                write_fail_decerr,
    // AXI4 master
    output logic           [     DOWN_ID_W-1:0] m_axi_awid,
    output zf_addr_t                            m_axi_awaddr,
    output logic           [               7:0] m_axi_awlen,
    output logic           [               2:0] m_axi_awsize,
    output logic           [               1:0] m_axi_awburst,
    output logic                                m_axi_awlock,
    output logic           [               3:0] m_axi_awcache,
    output logic           [               2:0] m_axi_awprot,
    output logic           [               3:0] m_axi_awqos,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic           [    AXI_DATA_W-1:0] m_axi_wdata,
    output logic           [    AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    input  logic           [     DOWN_ID_W-1:0] m_axi_bid,
    // The high response bit marks SLVERR and DECERR
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [               1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    output logic           [     DOWN_ID_W-1:0] m_axi_arid,
    output zf_addr_t                            m_axi_araddr,
    output logic           [               7:0] m_axi_arlen,
    output logic           [               2:0] m_axi_arsize,
    output logic           [               1:0] m_axi_arburst,
    output logic                                m_axi_arlock,
    output logic           [               3:0] m_axi_arcache,
    output logic           [               2:0] m_axi_arprot,
    output logic           [               3:0] m_axi_arqos,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    input  logic           [     DOWN_ID_W-1:0] m_axi_rid,
    input  logic           [    AXI_DATA_W-1:0] m_axi_rdata,
    // Beats are counted, so rlast is not needed, and the high response bit
    // marks SLVERR and DECERR
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [               1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready
);

  typedef logic [TRACK_W-1:0] slot_t;

  // Slot arrays take a power-of-two index; the rows past TRACK_SLOTS stay empty
  localparam int unsigned TRACK_ROWS = 2 ** TRACK_W;

  // Fixed attributes
  assign m_axi_awsize  = AXI_SIZE_32;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_NORMAL;
  assign m_axi_awprot  = '0;
  assign m_axi_awqos   = '0;
  assign m_axi_wstrb   = '1;
  assign m_axi_arsize  = AXI_SIZE_32;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE_NORMAL;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;

  // Tracked block transfers
  logic           [TRACK_ROWS-1:0] slot_valid_q;
  logic           [ WRITE_IDS-1:0] write_id_busy_q;
  logic                            write_id_found;
  logic           [WRITE_ID_W-1:0] write_id;
  logic           [TRACK_ROWS-1:0] slot_write_q;
  logic           [ DOWN_ID_W-1:0] slot_id_q       [TRACK_ROWS];
  zf_run_t                         slot_base_q     [TRACK_ROWS];
  zf_run_t                         slot_end_q      [TRACK_ROWS];
  zf_block_addr_t                  slot_block_q    [TRACK_ROWS];
  zf_addr_t                        slot_addr_q     [TRACK_ROWS];
  logic           [ SEG_IDX_W-1:0] slot_len_q      [TRACK_ROWS];
  logic           [ SEG_IDX_W-1:0] slot_beat_q     [TRACK_ROWS];
  logic           [TRACK_ROWS-1:0] slot_failed_q;
  logic           [TRACK_ROWS-1:0] slot_decerr_q;

  logic                            free_found;
  slot_t                           free_slot;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int slot = TRACK_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        free_found = 1'b1;
        free_slot  = slot_t'(slot);
      end
    end
  end

  // Lowest free block write ID
  always_comb begin
    write_id_found = 1'b0;
    write_id = '0;
    for (int id = WRITE_IDS - 1; id >= 0; id--) begin
      if (!write_id_busy_q[id]) begin
        write_id_found = 1'b1;
        write_id = WRITE_ID_W'(id);
      end
    end
  end

  // Block writes of one SMT line, which must land before the line
  logic [TRACK_SLOTS-1:0] line_match;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACK_SLOTS; slot++) begin
      line_match[slot] = slot_valid_q[slot] && slot_write_q[slot]
          && slot_block_q[slot][BLOCK_ADDR_W-1:ENTRY_IDX_W] == query_line;
    end
  end

  assign line_busy = |line_match;

  // Overlap of the checked run with tracked transfers
  logic [TRACK_SLOTS-1:0] overlap;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACK_SLOTS; slot++) begin
      overlap[slot] = slot_valid_q[slot] && (check_write || slot_write_q[slot])
          && check_base < slot_end_q[slot] && slot_base_q[slot] < check_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hazard <= 1'b1;
    else hazard <= |overlap || !free_found;
  end

  assign tracked_any = |slot_valid_q;

  // Read address channel
  logic rd_fire;
  logic wr_fire;

  assign rd_ready = !m_axi_arvalid && (!rd_cmd.track || free_found);
  assign rd_fire  = rd_valid && rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) m_axi_arvalid <= 1'b0;
    else if (rd_fire) m_axi_arvalid <= 1'b1;
    else if (m_axi_arready) m_axi_arvalid <= 1'b0;
  end

  // Gate the command and write beat registers, which load only with a
  // command
  logic command_clk;

  zf_clock_gate u_command_gate (
      .clk_i        (clk),
      .enable_i     (rd_valid || wr_valid),
      .test_enable_i(1'b0),
      .clk_o        (command_clk)
  );

  always_ff @(posedge command_clk) begin
    if (rd_fire) begin
      m_axi_arid   <= rd_cmd.id;
      m_axi_araddr <= rd_cmd.addr;
      m_axi_arlen  <= 8'(rd_cmd.len);
    end
  end

  // Write address and data channels. A new burst is taken in the cycle the
  // last beat of the previous one leaves.
  logic                              w_active_q;
  logic         [     SEG_IDX_W-1:0] w_beat_q;
  logic         [     SEG_IDX_W-1:0] w_len_q;
  zf_seg_data_t [SEGS_PER_BLOCK-1:0] w_data_q;
  logic                              w_free;
  logic         [     DOWN_ID_W-1:0] wr_id_used;

  logic                              rd_track_fire;

  assign rd_track_fire = rd_fire && rd_cmd.track;
  assign w_free = !w_active_q || (m_axi_wready && w_beat_q == w_len_q);
  assign wr_ready = (!m_axi_awvalid || m_axi_awready) && w_free
      && (!wr_cmd.track || (free_found && write_id_found)) && !rd_track_fire;
  assign wr_fire = wr_valid && wr_ready;
  assign wr_id_used = wr_cmd.track ? DOWN_ID_W'(write_id) : wr_cmd.id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      w_active_q <= 1'b0;
      w_beat_q <= '0;
    end else begin
      if (wr_fire) m_axi_awvalid <= 1'b1;
      else if (m_axi_awready) m_axi_awvalid <= 1'b0;
      if (wr_fire) begin
        w_active_q <= 1'b1;
        w_beat_q   <= '0;
      end else if (w_active_q && m_axi_wready) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_beat_q == w_len_q) w_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge command_clk) begin
    if (wr_fire) begin
      m_axi_awid <= wr_id_used;
      m_axi_awaddr <= wr_cmd.addr;
      m_axi_awlen <= 8'(wr_cmd.len);
      w_len_q <= wr_cmd.len;
      w_data_q <= wr_data;
    end
  end

  assign m_axi_wvalid = w_active_q;
  assign m_axi_wdata  = w_data_q[w_beat_q];
  assign m_axi_wlast  = w_beat_q == w_len_q;

  // Read beats wait in a register with a second one behind it, so that
  // rready comes from a flop and not from the miss engine's ready. Each beat
  // finds its transfer slot as it arrives.
  logic                           r_valid_q;
  logic         [  DOWN_ID_W-1:0] r_id_q;
  zf_seg_data_t                   r_data_q;
  logic                           r_error_q;
  logic                           r_decerr_q;
  slot_t                          r_slot_q;
  logic                           skid_valid_q;
  logic         [  DOWN_ID_W-1:0] skid_id_q;
  zf_seg_data_t                   skid_data_q;
  logic                           skid_error_q;
  logic                           skid_decerr_q;
  slot_t                          skid_slot_q;
  logic                           r_meta;
  logic                           r_take;
  logic                           r_in;
  logic                           r_head_load;
  logic         [TRACK_SLOTS-1:0] r_match;
  slot_t                          r_in_slot;
  slot_t                          r_slot;
  logic                           burst_open_q;

  assign r_meta = r_id_q[DOWN_ID_W-1];

  // A local answer that is shown and not yet taken keeps the port, like a
  // local burst that has started, so DRAM beats wait behind it
  logic local_open_q;
  logic local_shown_q;
  logic block_turn;

  assign block_turn = !local_open_q && !local_shown_q;
  assign r_take = r_valid_q && (r_meta || (xfer_r_ready && block_turn));
  assign m_axi_rready = !skid_valid_q;
  assign r_in = m_axi_rvalid && m_axi_rready;
  assign r_head_load = !r_valid_q || r_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (r_head_load) begin
      r_valid_q <= skid_valid_q || r_in;
      skid_valid_q <= 1'b0;
    end else if (r_in) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Slot of an arriving block beat
  always_comb begin
    r_in_slot = '0;
    for (int unsigned slot = 0; slot < TRACK_SLOTS; slot++) begin
      r_match[slot] = slot_valid_q[slot] && !slot_write_q[slot] && slot_id_q[slot] == m_axi_rid;
      if (r_match[slot]) r_in_slot = slot_t'(slot);
    end
  end

  // Gate the response registers, which load only with a beat, a held beat
  // moving up or a response
  logic response_clk;

  zf_clock_gate u_response_gate (
      .clk_i        (clk),
      .enable_i     (m_axi_rvalid || m_axi_bvalid || skid_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (response_clk)
  );

  always_ff @(posedge response_clk) begin
    if (r_head_load && skid_valid_q) begin
      r_id_q <= skid_id_q;
      r_data_q <= skid_data_q;
      r_error_q <= skid_error_q;
      r_decerr_q <= skid_decerr_q;
      r_slot_q <= skid_slot_q;
    end else if (r_head_load && r_in) begin
      r_id_q <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_error_q <= m_axi_rresp[1];
      r_decerr_q <= m_axi_rresp[0];
      r_slot_q <= r_in_slot;
    end
    if (!r_head_load && r_in) begin
      skid_id_q <= m_axi_rid;
      skid_data_q <= m_axi_rdata;
      skid_error_q <= m_axi_rresp[1];
      skid_decerr_q <= m_axi_rresp[0];
      skid_slot_q <= r_in_slot;
    end
  end

  assign r_slot = r_slot_q;

  assign meta_r_valid = r_valid_q && r_meta;
  assign meta_r_id = r_id_q;
  assign meta_r_data = r_data_q;
  assign meta_r_error = r_error_q;
  assign meta_r_decerr = r_decerr_q;

  // Block answers: DRAM beats first and local answers after the last beat
  // of a DRAM burst. DRAM bursts of different IDs can interleave, and the
  // miss engine gathers their beats per ID.
  logic r_block;
  logic r_last;

  assign r_block = r_valid_q && !r_meta && block_turn;
  assign r_last = slot_beat_q[r_slot] == slot_len_q[r_slot];
  assign local_r_ready = xfer_r_ready && !r_block && !burst_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_open_q  <= 1'b0;
      local_shown_q <= 1'b0;
    end else begin
      if (local_r_valid && local_r_ready) local_open_q <= !local_r.last;
      local_shown_q <= local_r_valid && !burst_open_q && !r_block && !xfer_r_ready;
    end
  end

  always_comb begin
    xfer_r_valid = r_block || (local_r_valid && !burst_open_q);
    xfer_r = local_r;
    if (r_block) begin
      xfer_r.id   = zf_xfer_id_t'(r_id_q);
      xfer_r.size = zf_size_t'(slot_len_q[r_slot]) + 1'b1;
      xfer_r.seg  = slot_beat_q[r_slot];
      xfer_r.data = r_data_q;
      xfer_r.last = r_last;
      xfer_r.resp = r_error_q ? RESP_SLVERR : RESP_OKAY;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) burst_open_q <= 1'b0;
    else if (r_block && xfer_r_ready) burst_open_q <= !r_last;
  end

  // Write responses pass through one register. Every response is used in
  // the cycle after it arrives: a block write retires its slot, and the line
  // writer, the stack spill and the SMT clear take theirs without a ready.
  // The register therefore never holds a response back, and bready stays
  // high.
  logic                    b_valid_q;
  logic  [  DOWN_ID_W-1:0] b_id_q;
  logic                    b_error_q;
  logic                    b_decerr_q;
  logic                    b_meta;
  logic  [TRACK_SLOTS-1:0] b_match;
  slot_t                   b_slot;

  assign b_meta = b_id_q[DOWN_ID_W-1];
  assign m_axi_bready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) b_valid_q <= 1'b0;
    else b_valid_q <= m_axi_bvalid;
  end

  always_ff @(posedge response_clk) begin
    if (m_axi_bvalid) begin
      b_id_q <= m_axi_bid;
      b_error_q <= m_axi_bresp[1];
      b_decerr_q <= m_axi_bresp[0];
    end
  end

  always_comb begin
    b_slot = '0;
    for (int unsigned slot = 0; slot < TRACK_SLOTS; slot++) begin
      b_match[slot] = slot_valid_q[slot] && slot_write_q[slot] && slot_id_q[slot] == b_id_q;
      if (b_match[slot]) b_slot = slot_t'(slot);
    end
  end

  assign meta_b_valid  = b_valid_q && b_meta;
  assign meta_b_id     = b_id_q;
  assign meta_b_error  = b_error_q;
  assign meta_b_decerr = b_decerr_q;

  // Write-backs are answered when their write is issued, so DRAM responses
  // of block writes only retire their slot
  assign local_b_ready = xfer_b_ready;
  assign xfer_b_valid  = local_b_valid;
  assign xfer_b        = local_b;

  // Slot updates: allocate at the command, retire at the last beat or the response
  logic r_retire;
  logic b_retire;
  logic track_new;

  assign r_retire  = r_block && xfer_r_ready && r_last;
  assign b_retire  = b_valid_q && !b_meta;
  assign track_new = rd_track_fire || (wr_fire && wr_cmd.track);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_id_busy_q <= '0;
    end else begin
      if (b_retire) write_id_busy_q[WRITE_ID_W'(b_id_q)] <= 1'b0;
      if (wr_fire && wr_cmd.track) write_id_busy_q[write_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      slot_failed_q <= '0;
    end else begin
      if (r_block && xfer_r_ready) begin
        slot_beat_q[r_slot] <= slot_beat_q[r_slot] + 1'b1;
        if (r_error_q) slot_failed_q[r_slot] <= 1'b1;
        if (r_error_q && !slot_failed_q[r_slot]) slot_decerr_q[r_slot] <= r_decerr_q;
      end
      if (r_retire) slot_valid_q[r_slot] <= 1'b0;
      if (b_retire) slot_valid_q[b_slot] <= 1'b0;
      if (track_new) begin
        slot_valid_q[free_slot]  <= 1'b1;
        slot_failed_q[free_slot] <= 1'b0;
        slot_beat_q[free_slot]   <= '0;
      end
    end
  end

  // Gate the slot contents, which load only when a tracked command is taken
  logic track_clk;

  zf_clock_gate u_track_gate (
      .clk_i        (clk),
      .enable_i     (track_new),
      .test_enable_i(1'b0),
      .clk_o        (track_clk)
  );

  always_ff @(posedge track_clk) begin
    if (track_new) begin
      slot_write_q[free_slot] <= !rd_track_fire;
      if (rd_track_fire) begin
        slot_id_q[free_slot] <= rd_cmd.id;
        slot_base_q[free_slot] <= rd_base;
        slot_end_q[free_slot] <= rd_end;
        slot_block_q[free_slot] <= rd_block;
        slot_addr_q[free_slot] <= rd_cmd.addr;
        slot_len_q[free_slot] <= rd_cmd.len;
      end else begin
        slot_id_q[free_slot] <= wr_id_used;
        slot_base_q[free_slot] <= wr_base;
        slot_end_q[free_slot] <= wr_end;
        slot_block_q[free_slot] <= wr_block;
        slot_addr_q[free_slot] <= wr_cmd.addr;
        slot_len_q[free_slot] <= wr_cmd.len;
      end
    end
  end

  // Fence: the block writes in flight at its start, each cleared by its
  // response, so writes issued after the start never hold it
  logic [TRACK_ROWS-1:0] fence_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q <= '0;
    end else if (fence_start) begin
      fence_q <= slot_valid_q & slot_write_q;
      if (b_retire) fence_q[b_slot] <= 1'b0;
    end else if (b_retire) begin
      fence_q[b_slot] <= 1'b0;
    end
  end

  assign fence_clear = fence_q == '0;

  // One failure report per transfer at its end, with the response of its
  // first failed beat
  assign read_fail = r_retire && (slot_failed_q[r_slot] || r_error_q);
  assign read_fail_addr = slot_addr_q[r_slot];
  assign read_fail_decerr = slot_failed_q[r_slot] ? slot_decerr_q[r_slot] : r_decerr_q;
  assign write_fail = b_retire && b_error_q;
  assign write_fail_addr = slot_addr_q[b_slot];
  assign write_fail_decerr = b_decerr_q;

endmodule
