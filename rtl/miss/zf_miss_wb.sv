// Miss engine write-back slots and address table

module zf_miss_wb
  import zf_pkg::*;
#(
    localparam int unsigned WB_ADDR_W = WB_SLOT_W + SEG_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Open stage
    input  logic          open_apply,
    input  zf_mshr_open_t open_q,
    output logic          open_accept,
    output zf_wb_entry_t  open_entry,

    // Address table
    output logic           [WB_ADDR_ENTRIES-1:0] table_valid,
    output zf_block_addr_t [WB_ADDR_ENTRIES-1:0] table_block,
    output logic           [WB_ADDR_ENTRIES-1:0] table_free,

    // Data port D
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_data_cmd_t cmd,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  zf_data_rsp_t rsp,

    // Downstream writes
    output logic           req_valid,
    input  logic           req_ready,
    output zf_xfer_req_t   req,
    output logic           wdata_valid,
    input  logic           wdata_ready,
    output zf_xfer_wdata_t wdata,
    input  logic           wresp_valid,
    output logic           wresp_ready,
    input  zf_xfer_wresp_t wresp,

    // Segment release and error log
    output logic          release_valid,
    input  logic          release_ready,
    output zf_seg_free_t  release_segs,
    output logic          err_valid,
    input  logic          err_ready,
    output zf_err_event_t err,

    // Events
    output logic read_done_valid,
    output logic slot_freed,
    output logic write_back_sent,
    output logic busy
);

  // Slots
  logic           [  WB_DATA_SLOTS-1:0] slot_valid_q;
  zf_wb_entry_t   [  WB_DATA_SLOTS-1:0] slot_entry_q;
  zf_block_addr_t [  WB_DATA_SLOTS-1:0] slot_block_q;
  zf_size_t       [  WB_DATA_SLOTS-1:0] slot_src_size_q;
  zf_size_t       [  WB_DATA_SLOTS-1:0] slot_size_q;
  zf_seg_ptrs_t   [  WB_DATA_SLOTS-1:0] slot_ptrs_q;
  logic           [  WB_DATA_SLOTS-1:0] slot_release_q;
  logic           [  WB_DATA_SLOTS-1:0] slot_zero_q;
  logic           [  WB_DATA_SLOTS-1:0] slot_damaged_q;
  logic           [  WB_DATA_SLOTS-1:0] slot_complete_q;
  logic           [  WB_DATA_SLOTS-1:0] slot_rel_pending_q;

  // Open evaluation
  logic           [  WB_DATA_SLOTS-1:0] slot_free_vec;
  zf_wb_slot_t                          slot_pick;
  logic           [WB_ADDR_ENTRIES-1:0] entry_free_vec;
  zf_wb_entry_t                         entry_pick;
  logic                                 in_table;
  logic                                 open_take;

  // Port D reads in open order
  zf_wb_slot_t    [  WB_DATA_SLOTS-1:0] read_fifo_q;
  zf_wb_slot_t                          read_head_q;
  zf_wb_slot_t                          read_tail_q;
  logic           [        WB_SLOT_W:0] read_level_q;
  logic                                 read_active_q;
  zf_wb_slot_t                          read_slot_q;
  zf_seg_idx_t                          read_seg_q;
  logic                                 read_last;
  logic                                 read_pop;
  logic                                 read_zero;

  // Responses
  zf_wb_slot_t                          rsp_slot;
  zf_seg_idx_t                          rsp_seg;
  logic                                 rsp_last;
  logic                                 rsp_raw;
  logic                                 rsp_take;

  // Buffer write sources
  logic                                 buf_wr_en;
  logic           [      WB_ADDR_W-1:0] buf_wr_addr;
  zf_seg_data_t                         buf_wr_data;
  logic                                 codec_wr_en;
  logic           [      WB_ADDR_W-1:0] codec_wr_addr;
  zf_seg_data_t                         codec_wr_data;
  logic                                 codec_done;
  zf_wb_slot_t                          codec_slot;
  logic                                 codec_damaged;
  logic                                 codec_resize;
  zf_size_t                             codec_size;
  logic                                 rsp_codec_ready;
  logic                                 rsp_to_buffer;

  // Request stage
  logic                                 req_valid_q;
  logic                                 discard_q;
  zf_wb_slot_t                          req_slot_q;
  logic           [  WB_DATA_SLOTS-1:0] slot_picked_q;
  logic           [  WB_DATA_SLOTS-1:0] send_candidates;
  zf_wb_slot_t                          send_pick;
  logic                                 req_fire;
  logic                                 discard_done;
  logic                                 pick_take;
  logic           [        SEG_IDX_W:0] req_beats;
  logic                                 req_stage_free;

  // Slots whose request is sent, in request order
  zf_wb_slot_t    [  WB_DATA_SLOTS-1:0] data_fifo_q;
  zf_wb_slot_t                          data_head_q;
  zf_wb_slot_t                          data_tail_q;
  logic           [        WB_SLOT_W:0] data_level_q;
  logic                                 data_push;
  logic                                 data_pop;
  zf_wb_slot_t                          data_slot;
  logic           [        SEG_IDX_W:0] data_beats;
  logic           [      SEG_IDX_W-1:0] issue_q;
  logic                                 issue_last;

  // Data stage
  logic                                 buf_rd_en;
  zf_seg_data_t                         buf_rd_data;
  logic                                 out_valid_q;
  zf_wb_slot_t                          out_slot_q;
  logic                                 out_last_q;
  logic                                 out_zero_q;
  logic                                 data_free;

  // Error log
  logic                                 resp_err_q;
  zf_wb_entry_t                         resp_err_entry_q;
  zf_block_addr_t                       resp_err_block_q;
  logic           [  WB_DATA_SLOTS-1:0] rel_pick_vec;
  zf_wb_slot_t                          rel_pick;

  function automatic zf_wb_slot_t lowest_slot(input logic [WB_DATA_SLOTS-1:0] vec);
    zf_wb_slot_t index;
    index = '0;
    for (int s = WB_DATA_SLOTS - 1; s >= 0; s--) begin
      if (vec[s]) index = zf_wb_slot_t'(s);
    end
    return index;
  endfunction

  // Take a slot and a table entry, refused while the block is in the table
  assign slot_free_vec = ~slot_valid_q;
  assign slot_pick = lowest_slot(slot_free_vec);
  assign entry_free_vec = ~table_valid;

  always_comb begin
    entry_pick = '0;
    for (int e = WB_ADDR_ENTRIES - 1; e >= 0; e--) begin
      if (entry_free_vec[e]) entry_pick = zf_wb_entry_t'(e);
    end
    in_table = 1'b0;
    for (int unsigned e = 0; e < WB_ADDR_ENTRIES; e++) begin
      if (table_valid[e] && !table_free[e] && (table_block[e] == open_q.block)) in_table = 1'b1;
    end
  end

  assign open_accept = (|slot_free_vec) && (|entry_free_vec) && !in_table;
  assign open_entry = entry_pick;
  assign open_take = open_apply && open_accept;

  // Read issue, the next slot starts as the last read of the previous one goes
  assign read_last = cmd_valid && cmd_ready &&
      (SIZE_W'(read_seg_q) + 1'b1 == slot_src_size_q[read_slot_q]);
  assign read_pop = (!read_active_q || read_last) && (read_level_q != '0);
  assign read_zero = slot_src_size_q[read_fifo_q[read_head_q]] == '0;
  assign cmd_valid = read_active_q;
  assign cmd.write = 1'b0;
  assign cmd.ptr = slot_ptrs_q[read_slot_q][read_seg_q];
  assign cmd.mask = '0;
  assign cmd.poison = '0;
  assign cmd.data = '0;
  assign cmd.id = DATA_ID_W'({read_slot_q, read_seg_q});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      read_level_q <= '0;
      read_active_q <= 1'b0;
      read_seg_q <= '0;
    end else begin
      if (open_take) read_tail_q <= read_tail_q + 1'b1;
      if (read_pop) read_head_q <= read_head_q + 1'b1;
      read_level_q <= read_level_q + (WB_SLOT_W + 1)'(open_take) - (WB_SLOT_W + 1)'(read_pop);
      if (read_pop) begin
        read_active_q <= !read_zero;
        read_seg_q <= '0;
      end else if (cmd_valid && cmd_ready) begin
        read_seg_q <= read_seg_q + 1'b1;
        if (read_last) read_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) read_fifo_q[read_tail_q] <= slot_pick;
    if (read_pop) read_slot_q <= read_fifo_q[read_head_q];
  end

  // Response bookkeeping
  assign rsp_slot = rsp.id[SEG_IDX_W+:WB_SLOT_W];
  assign rsp_seg  = rsp.id[SEG_IDX_W-1:0];
  assign rsp_last = SIZE_W'(rsp_seg) + 1'b1 == slot_src_size_q[rsp_slot];
  assign rsp_raw  = slot_src_size_q[rsp_slot] == SIZE_RAW;
  assign rsp_take = rsp_valid && rsp_ready;

  // Codec path per variant
  if (VARIANT == VARIANT_C) begin : g_decompress
    logic         cmd_sent_q;
    logic         dec_cmd_valid;
    logic         dec_cmd_ready;
    logic         dec_seg_valid;
    logic         dec_seg_ready;
    logic         dec_out_valid;
    zf_seg_data_t dec_out_data;
    zf_seg_idx_t  dec_out_index;
    logic         dec_out_last;
    logic         dec_out_error;
    zf_wb_slot_t  dec_out_tag;

    // Compressed blocks pass the decompressor, raw ones go to the buffer
    assign dec_cmd_valid   = rsp_valid && !rsp_raw && !cmd_sent_q;
    assign dec_seg_valid   = rsp_valid && !rsp_raw && cmd_sent_q;
    assign rsp_codec_ready = dec_seg_valid && dec_seg_ready;
    assign rsp_to_buffer   = rsp_raw;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cmd_sent_q <= 1'b0;
      end else if (dec_cmd_valid && dec_cmd_ready) begin
        cmd_sent_q <= 1'b1;
      end else if (dec_seg_valid && dec_seg_ready && rsp_last) begin
        cmd_sent_q <= 1'b0;
      end
    end

    zf_decompressor #(
        .TAG_W(WB_SLOT_W)
    ) u_wb_decompressor (
        .clk       (clk),
        .rst_n     (rst_n),
        .cmd_valid (dec_cmd_valid),
        .cmd_ready (dec_cmd_ready),
        .cmd_size  (slot_src_size_q[rsp_slot]),
        .cmd_sector(1'b0),
        .cmd_tag   (rsp_slot),
        .seg_valid (dec_seg_valid),
        .seg_ready (dec_seg_ready),
        .seg_data  (rsp.data),
        .out_valid (dec_out_valid),
        .out_ready (1'b1),
        .out_data  (dec_out_data),
        .out_index (dec_out_index),
        .out_last  (dec_out_last),
        .out_error (dec_out_error),
        .out_tag   (dec_out_tag)
    );

    assign codec_wr_en = dec_out_valid;
    assign codec_wr_addr = {dec_out_tag, dec_out_index};
    assign codec_wr_data = dec_out_data;
    assign codec_done = dec_out_valid && dec_out_last;
    assign codec_slot = dec_out_tag;
    assign codec_damaged = dec_out_error;
    assign codec_resize = 1'b0;
    assign codec_size = SIZE_RAW;
  end else begin : g_compress
    logic                            half_q;
    logic                            comp_in_valid;
    logic                            comp_in_ready;
    logic                            comp_out_valid;
    logic                            comp_out_ready;
    zf_size_t                        comp_out_size;
    logic        [CODEC_IMAGE_W-1:0] comp_out_image;
    zf_wb_slot_t                     comp_out_tag;
    logic        [    SEG_IDX_W-1:0] image_seg_q;
    logic                            image_write;

    // Raw blocks are compressed while they are copied to the buffer
    assign comp_in_valid   = rsp_valid && rsp_raw && (!half_q || !codec_wr_en);
    assign rsp_codec_ready = comp_in_valid && comp_in_ready && half_q;
    assign rsp_to_buffer   = !rsp_raw;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        half_q <= 1'b0;
      end else if (comp_in_valid && comp_in_ready) begin
        half_q <= !half_q;
      end
    end

    zf_compressor #(
        .TAG_W(WB_SLOT_W)
    ) u_wb_compressor (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (comp_in_valid),
        .in_ready (comp_in_ready),
        .in_data  (half_q ? rsp.data[SEG_W-1:CODEC_BEAT_W] : rsp.data[CODEC_BEAT_W-1:0]),
        .in_tag   (rsp_slot),
        .out_valid(comp_out_valid),
        .out_ready(comp_out_ready),
        .out_size (comp_out_size),
        .out_image(comp_out_image),
        .out_tag  (comp_out_tag)
    );

    // Write the image over the raw copy, one segment per cycle
    assign image_write = comp_out_valid && (comp_out_size != '0) && (comp_out_size != SIZE_RAW);
    assign comp_out_ready = !image_write || (SIZE_W'(image_seg_q) + 1'b1 == comp_out_size);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        image_seg_q <= '0;
      end else if (image_write) begin
        image_seg_q <= comp_out_ready ? '0 : image_seg_q + 1'b1;
      end
    end

    assign codec_wr_en   = image_write;
    assign codec_wr_addr = {comp_out_tag, image_seg_q};
    // Select the image segment without indexing past the third
    always_comb begin
      codec_wr_data = '0;
      for (int unsigned segment = 0; segment < IMAGE_SEGS; segment++) begin
        if (image_seg_q == SEG_IDX_W'(segment)) begin
          codec_wr_data = comp_out_image[segment*SEG_W+:SEG_W];
        end
      end
    end
    assign codec_done = comp_out_valid && comp_out_ready;
    assign codec_slot = comp_out_tag;
    assign codec_damaged = 1'b0;
    assign codec_resize = 1'b1;
    assign codec_size = comp_out_size;
  end

  // Buffer write, codec results first. Qualify ready with valid, because the
  // path choice reads the response ID, which is undefined between responses.
  assign rsp_ready   = rsp_valid && (rsp_to_buffer ? !codec_wr_en : rsp_codec_ready);
  assign buf_wr_en   = codec_wr_en || (rsp_take && (rsp_raw || VARIANT == VARIANT_U));
  assign buf_wr_addr = codec_wr_en ? codec_wr_addr : {rsp_slot, rsp_seg};
  assign buf_wr_data = codec_wr_en ? codec_wr_data : rsp.data;

  zf_ram_1r1w #(
      .DEPTH(WB_DATA_SLOTS * SEGS_PER_BLOCK),
      .WIDTH(SEG_W)
  ) u_wb_buffer (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr({data_slot, issue_q}),
      .rd_data(buf_rd_data)
  );

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_damaged_q <= '0;
      slot_complete_q <= '0;
      slot_rel_pending_q <= '0;
    end else begin
      if (open_take) begin
        slot_valid_q[slot_pick] <= 1'b1;
        slot_damaged_q[slot_pick] <= 1'b0;
        slot_complete_q[slot_pick] <= 1'b0;
        slot_rel_pending_q[slot_pick] <= 1'b0;
      end
      if (read_pop && read_zero) slot_complete_q[read_fifo_q[read_head_q]] <= 1'b1;
      if (rsp_take) begin
        if (|rsp.uncorrectable) slot_damaged_q[rsp_slot] <= 1'b1;
        if (rsp_last) begin
          slot_rel_pending_q[rsp_slot] <= slot_release_q[rsp_slot];
          if (rsp_raw == (VARIANT == VARIANT_C)) slot_complete_q[rsp_slot] <= 1'b1;
        end
      end
      if (codec_done) begin
        slot_complete_q[codec_slot] <= 1'b1;
        if (codec_damaged) slot_damaged_q[codec_slot] <= 1'b1;
      end
      if (release_valid && release_ready) slot_rel_pending_q[rel_pick] <= 1'b0;
      if (req_stage_free) slot_valid_q[req_slot_q] <= 1'b0;
      if (data_free) slot_valid_q[out_slot_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) begin
      slot_entry_q[slot_pick] <= entry_pick;
      slot_block_q[slot_pick] <= open_q.block;
      slot_src_size_q[slot_pick] <= open_q.entry.size;
      slot_size_q[slot_pick] <= open_q.entry.size;
      slot_ptrs_q[slot_pick] <= open_q.ptrs;
      slot_release_q[slot_pick] <= open_q.req_kind != REQ_CLEAN;
      slot_zero_q[slot_pick] <= open_q.entry.size == '0;
    end
    if (codec_done && codec_resize) slot_size_q[codec_slot] <= codec_size;
  end

  // Port D reads done, the block may be released and stops being busy
  assign read_done_valid = rsp_take && rsp_last;

  // Segment release once every read has returned
  assign rel_pick_vec = slot_rel_pending_q;
  assign rel_pick = lowest_slot(rel_pick_vec);
  assign release_valid = |slot_rel_pending_q;
  always_comb begin
    release_segs.ptrs = slot_ptrs_q[rel_pick];
    for (int unsigned k = 0; k < SEGS_PER_BLOCK; k++) begin
      release_segs.mask[k] = SIZE_W'(k) < slot_src_size_q[rel_pick];
    end
  end

  // Pick complete slots for their requests, or discard damaged ones. A pick
  // marks its slot, so the next one can load as the request is taken.
  assign send_candidates = slot_valid_q & slot_complete_q & ~slot_rel_pending_q & ~slot_picked_q;
  assign send_pick = lowest_slot(send_candidates);
  assign req_fire = req_valid_q && req_ready;
  assign discard_done = discard_q && err_ready && !resp_err_q;
  assign pick_take = (|send_candidates) && (!req_valid_q || req_ready) && (!discard_q || discard_done);
  assign req_beats = (VARIANT == VARIANT_C) ? (SEG_IDX_W + 1)'(SEGS_PER_BLOCK) :
      (SEG_IDX_W + 1)'(slot_size_q[req_slot_q]);
  assign req_stage_free = (req_fire && req_beats == '0) || discard_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      discard_q <= 1'b0;
      slot_picked_q <= '0;
    end else begin
      if (pick_take) begin
        req_valid_q <= !slot_damaged_q[send_pick];
        discard_q   <= slot_damaged_q[send_pick];
      end else begin
        if (req_fire) req_valid_q <= 1'b0;
        if (discard_done) discard_q <= 1'b0;
      end
      if (open_take) slot_picked_q[slot_pick] <= 1'b0;
      if (pick_take) slot_picked_q[send_pick] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) req_slot_q <= send_pick;
  end

  assign req_valid = req_valid_q;
  assign req.write = 1'b1;
  assign req.block = slot_block_q[req_slot_q];
  assign req.size = (VARIANT == VARIANT_C) ? SIZE_RAW : slot_size_q[req_slot_q];
  assign req.id = zf_xfer_id_t'(slot_entry_q[req_slot_q]);
  assign write_back_sent = req_fire;

  // Queue the slots with data in request order
  assign data_push = req_fire && req_beats != '0;
  assign data_pop = buf_rd_en && issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_head_q  <= '0;
      data_tail_q  <= '0;
      data_level_q <= '0;
    end else begin
      if (data_push) data_tail_q <= data_tail_q + 1'b1;
      if (data_pop) data_head_q <= data_head_q + 1'b1;
      data_level_q <= data_level_q + (WB_SLOT_W + 1)'(data_push) - (WB_SLOT_W + 1)'(data_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (data_push) data_fifo_q[data_tail_q] <= req_slot_q;
  end

  // Read the buffer one beat per cycle, the next block right behind the last
  // beat of the previous one
  assign data_slot = data_fifo_q[data_head_q];
  assign data_beats = (VARIANT == VARIANT_C) ? (SEG_IDX_W + 1)'(SEGS_PER_BLOCK) :
      (SEG_IDX_W + 1)'(slot_size_q[data_slot]);
  assign issue_last = (SEG_IDX_W + 1)'(issue_q) + 1'b1 == data_beats;
  assign buf_rd_en = (data_level_q != '0) && (!out_valid_q || wdata_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (buf_rd_en) issue_q <= issue_last ? '0 : issue_q + 1'b1;
      if (buf_rd_en) begin
        out_valid_q <= 1'b1;
      end else if (wdata_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buf_rd_en) begin
      out_slot_q <= data_slot;
      out_last_q <= issue_last;
      out_zero_q <= slot_zero_q[data_slot];
    end
  end

  assign wdata_valid = out_valid_q;
  assign wdata.data  = out_zero_q ? '0 : buf_rd_data;
  assign wdata.last  = out_last_q;
  assign data_free   = wdata_valid && wdata_ready && out_last_q;

  // Address table, held until the write response
  assign wresp_ready = !resp_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid <= '0;
      resp_err_q  <= 1'b0;
    end else begin
      table_valid <= (table_valid | ({WB_ADDR_ENTRIES{open_take}} &
          (WB_ADDR_ENTRIES'(1) << entry_pick))) & ~table_free;
      if (wresp_valid && wresp_ready && wresp.resp[1]) begin
        resp_err_q <= 1'b1;
      end else if (err_ready) begin
        resp_err_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) table_block[entry_pick] <= open_q.block;
    if (wresp_valid && wresp_ready) begin
      resp_err_entry_q <= zf_wb_entry_t'(wresp.id);
      resp_err_block_q <= table_block[zf_wb_entry_t'(wresp.id)];
    end
  end

  always_comb begin
    table_free = '0;
    if (wresp_valid && wresp_ready) table_free[zf_wb_entry_t'(wresp.id)] = 1'b1;
    if (discard_done) table_free[slot_entry_q[req_slot_q]] = 1'b1;
  end

  // Error log, failed write responses before discarded blocks
  always_comb begin
    err_valid  = resp_err_q || discard_q;
    err.source = UNIT_MISS;
    if (resp_err_q) begin
      err.kind   = ERR_WRITE_BACK_DOWNSTREAM;
      err.detail = ERR_DETAIL_W'(resp_err_entry_q);
      err.addr   = block_base(resp_err_block_q);
    end else begin
      err.kind   = ERR_WRITE_BACK_DISCARDED;
      err.detail = '0;
      err.addr   = block_base(slot_block_q[req_slot_q]);
    end
  end

  assign slot_freed = req_stage_free || data_free || (|table_free);
  assign busy = (|slot_valid_q) || (|table_valid);

  // Read responses carry no correction report here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{rsp.write, rsp.corrected, rsp.id, wresp.id, open_q};

endmodule
