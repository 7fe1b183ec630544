// Miss engine write-back slots and address table

module zf_miss_wb
  import zf_pkg::*;
#(
    localparam int unsigned WB_ADDR_W = WB_SLOT_W + SEG_IDX_W,
    localparam int unsigned READ_LANES = (VARIANT == VARIANT_U) ? 2 : 1,
    localparam int unsigned LANE_W = (READ_LANES > 1) ? $clog2(READ_LANES) : 1,
    localparam int unsigned WAIT_DEPTH = 4,
    localparam int unsigned WAIT_W = $clog2(WAIT_DEPTH),
    localparam int unsigned ROOM_W = ((WB_SLOT_W > WAIT_W) ? WB_SLOT_W : WAIT_W) + 1,
    localparam logic [1:0] CLASS_BLOCK_DATA = 2'd0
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
    output logic busy,
    output logic work_left,
    output logic [WB_SLOT_W:0] slot_room
);

  // Slots
  logic           [WB_DATA_SLOTS-1:0]             slot_valid_q;
  zf_wb_entry_t   [WB_DATA_SLOTS-1:0]             slot_entry_q;
  zf_block_addr_t [WB_DATA_SLOTS-1:0]             slot_block_q;
  zf_size_t       [WB_DATA_SLOTS-1:0]             slot_src_size_q;
  zf_size_t       [WB_DATA_SLOTS-1:0]             slot_size_q;
  zf_seg_ptrs_t   [WB_DATA_SLOTS-1:0]             slot_ptrs_q;
  logic           [WB_DATA_SLOTS-1:0]             slot_release_q;
  logic           [WB_DATA_SLOTS-1:0]             slot_zero_q;
  logic           [WB_DATA_SLOTS-1:0]             slot_damaged_q;
  logic           [WB_DATA_SLOTS-1:0]             slot_complete_q;
  logic           [WB_DATA_SLOTS-1:0]             slot_rel_pending_q;
  logic           [WB_DATA_SLOTS-1:0]             slot_image_q;
  logic           [WB_DATA_SLOTS-1:0][LANE_W-1:0] slot_lane_q;

  // An open waiting for a slot
  typedef struct packed {
    zf_wb_entry_t   entry;
    zf_block_addr_t block;
    zf_size_t       size;
    zf_seg_ptrs_t   ptrs;
    logic           release_segs;
  } wait_open_t;

  // Open evaluation
  logic           [  WB_DATA_SLOTS-1:0] slot_free_vec;
  zf_wb_slot_t                          slot_pick;
  logic           [WB_ADDR_ENTRIES-1:0] entry_free_vec;
  zf_wb_entry_t                         entry_pick;
  logic                                 in_table;
  logic                                 open_take;
  wait_open_t                           open_record;

  // Opens waiting for a slot, in open order
  wait_open_t     [     WAIT_DEPTH-1:0] wait_q;
  logic           [         WAIT_W-1:0] wait_head_q;
  logic           [         WAIT_W-1:0] wait_tail_q;
  logic           [           WAIT_W:0] wait_level_q;
  logic                                 wait_push;
  logic                                 wait_pop;
  logic                                 slot_load;
  wait_open_t                           load_record;
  logic           [        WB_SLOT_W:0] free_count;
  logic           [        WB_SLOT_W:0] slot_room_q;

  // Port D reads in open order, spread over the read lanes
  zf_wb_slot_t    [  WB_DATA_SLOTS-1:0] read_fifo_q;
  zf_wb_slot_t                          read_head_q;
  zf_wb_slot_t                          read_tail_q;
  logic           [        WB_SLOT_W:0] read_level_q;
  logic           [     READ_LANES-1:0] lane_active_q;
  logic           [     READ_LANES-1:0] lane_issued_q;
  logic           [     READ_LANES-1:0] lane_ready;
  zf_wb_slot_t    [     READ_LANES-1:0] lane_slot_q;
  zf_seg_idx_t    [     READ_LANES-1:0] lane_seg_q;
  logic                                 lane_turn_q;
  logic                                 issue_wait_q;
  logic           [         LANE_W-1:0] issue_wait_lane_q;
  logic           [         LANE_W-1:0] issue_lane;
  logic           [         LANE_W-1:0] pop_lane;
  logic           [     READ_LANES-1:0] lane_free;
  zf_wb_slot_t                          read_slot;
  zf_seg_idx_t                          read_seg;
  zf_seg_ptr_t    [     READ_LANES-1:0] lane_ptr;
  zf_seg_ptr_t                          read_ptr;
  logic                                 read_fire;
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
  logic                                 image_wr_en;
  logic           [      WB_ADDR_W-1:0] image_wr_addr;
  zf_seg_data_t                         image_wr_data;
  logic           [     READ_LANES-1:0] codec_done;
  zf_wb_slot_t    [     READ_LANES-1:0] codec_slot;
  logic           [     READ_LANES-1:0] codec_damaged;
  logic           [     READ_LANES-1:0] codec_resize;
  zf_size_t       [     READ_LANES-1:0] codec_size;
  logic                                 codec_busy;
  logic                                 rsp_codec_ready;
  logic                                 rsp_to_buffer;

  // Request stage
  logic                                 req_valid_q;
  logic                                 discard_q;
  zf_wb_slot_t                          req_slot_q;
  zf_block_addr_t                       req_block_q;
  zf_size_t                             req_size_q;
  zf_xfer_id_t                          req_id_q;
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
  logic                                 data_read;
  logic                                 data_image;
  logic                                 buf_rd_en;
  zf_seg_data_t                         buf_rd_data;
  logic                                 image_rd_en;
  zf_seg_data_t                         image_rd_data;
  logic                                 out_image_q;
  logic                                 slot_clk;
  logic                                 out_valid_q;
  logic                                 out_last_q;
  logic                                 out_zero_q;

  // Error log
  logic                                 resp_err_q;
  zf_resp_e                             resp_err_code_q;
  zf_block_addr_t                       resp_err_block_q;
  logic           [  WB_DATA_SLOTS-1:0] rel_pick_vec;
  zf_wb_slot_t                          rel_pick;
  logic                                 rel_wait_q;
  zf_wb_slot_t                          rel_wait_slot_q;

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

  // An open that finds every slot busy waits for the next one to free, so
  // that the victim is not sent back to its pool for a slot a few cycles away
  assign open_accept = ((|slot_free_vec) || (wait_level_q != (WAIT_W + 1)'(WAIT_DEPTH))) &&
      (|entry_free_vec) && !in_table;
  assign open_entry = entry_pick;
  assign open_take = open_apply && open_accept;

  assign open_record.entry = entry_pick;
  assign open_record.block = open_q.block;
  assign open_record.size = open_q.entry.size;
  assign open_record.ptrs = open_q.ptrs;
  assign open_record.release_segs = open_q.req_kind != REQ_CLEAN;

  // Load a free slot from the oldest waiting open, or from the new one
  assign wait_pop = (|slot_free_vec) && (wait_level_q != '0);
  assign wait_push = open_take && ((wait_level_q != '0) || !(|slot_free_vec));
  assign slot_load = wait_pop || (open_take && !wait_push);
  assign load_record = wait_pop ? wait_q[wait_head_q] : open_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_head_q  <= '0;
      wait_tail_q  <= '0;
      wait_level_q <= '0;
    end else begin
      if (wait_push) wait_tail_q <= wait_tail_q + 1'b1;
      if (wait_pop) wait_head_q <= wait_head_q + 1'b1;
      wait_level_q <= wait_level_q + (WAIT_W + 1)'(wait_push) - (WAIT_W + 1)'(wait_pop);
    end
  end

  // Read issue. A slot takes a free lane in open order. With two lanes a lane
  // reads at most every other cycle, the rate of its compressor, so the
  // responses of two blocks interleave and neither compressor holds up the
  // other. A command that waits for ready keeps its lane.
  always_comb begin
    issue_lane = '0;
    pop_lane   = '0;
    for (int lane = READ_LANES - 1; lane >= 0; lane--) begin
      lane_ready[lane] = lane_active_q[lane] && !(READ_LANES > 1 && lane_issued_q[lane]);
      if (lane_ready[lane]) issue_lane = LANE_W'(lane);
      if (lane_free[lane]) pop_lane = LANE_W'(lane);
    end
    if (READ_LANES > 1 && (&lane_ready)) issue_lane = LANE_W'(lane_turn_q);
    if (issue_wait_q) issue_lane = issue_wait_lane_q;
  end

  // Look up every lane's pointer before the lane is chosen. The port D bank
  // feeds the port B order in the install path, which is short of time.
  always_comb begin
    for (int unsigned lane = 0; lane < READ_LANES; lane++) begin
      lane_ptr[lane] = slot_ptrs_q[lane_slot_q[lane]][lane_seg_q[lane]];
    end
  end

  // Select the issuing lane's slot, segment and pointer
  always_comb begin
    read_slot = '0;
    read_seg  = '0;
    read_ptr  = slot_ptrs_q[0][0];
    for (int unsigned lane = 0; lane < READ_LANES; lane++) begin
      if (issue_lane == LANE_W'(lane)) begin
        read_slot = lane_slot_q[lane];
        read_seg  = lane_seg_q[lane];
        read_ptr  = lane_ptr[lane];
      end
    end
  end

  assign read_fire = cmd_valid && cmd_ready;
  assign read_last = read_fire && (SIZE_W'(read_seg) + 1'b1 == slot_src_size_q[read_slot]);

  always_comb begin
    for (int unsigned lane = 0; lane < READ_LANES; lane++) begin
      lane_free[lane] = !lane_active_q[lane] || (read_last && issue_lane == LANE_W'(lane));
    end
  end

  assign read_pop = (|lane_free) && (read_level_q != '0);
  assign read_zero = slot_src_size_q[read_fifo_q[read_head_q]] == '0;
  assign cmd_valid = |lane_ready;
  assign cmd.write = 1'b0;
  assign cmd.ptr = read_ptr;
  assign cmd.mask = '0;
  assign cmd.poison = '0;
  assign cmd.data = '0;
  assign cmd.id = DATA_ID_W'({read_slot, read_seg});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      read_level_q <= '0;
      lane_active_q <= '0;
      lane_issued_q <= '0;
      lane_seg_q <= '0;
      lane_turn_q <= 1'b0;
      issue_wait_q <= 1'b0;
    end else begin
      issue_wait_q <= cmd_valid && !cmd_ready;
      if (slot_load) read_tail_q <= read_tail_q + 1'b1;
      if (read_pop) read_head_q <= read_head_q + 1'b1;
      read_level_q <= read_level_q + (WB_SLOT_W + 1)'(slot_load) - (WB_SLOT_W + 1)'(read_pop);
      if (read_fire) lane_turn_q <= !issue_lane[0];
      for (int unsigned lane = 0; lane < READ_LANES; lane++) begin
        lane_issued_q[lane] <= read_fire && issue_lane == LANE_W'(lane);
        if (read_pop && pop_lane == LANE_W'(lane)) begin
          lane_active_q[lane] <= !read_zero;
          lane_seg_q[lane] <= '0;
        end else if (read_fire && issue_lane == LANE_W'(lane)) begin
          lane_seg_q[lane] <= read_seg + 1'b1;
          if (read_last) lane_active_q[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) read_fifo_q[read_tail_q] <= slot_pick;
    if (cmd_valid) issue_wait_lane_q <= issue_lane;
    for (int unsigned lane = 0; lane < READ_LANES; lane++) begin
      if (read_pop && pop_lane == LANE_W'(lane)) lane_slot_q[lane] <= read_fifo_q[read_head_q];
    end
    if (read_pop) slot_lane_q[read_fifo_q[read_head_q]] <= pop_lane;
  end

  // Response bookkeeping
  assign rsp_slot = rsp.id[SEG_IDX_W+:WB_SLOT_W];
  assign rsp_seg  = rsp.id[SEG_IDX_W-1:0];
  assign rsp_last = SIZE_W'(rsp_seg) + 1'b1 == slot_src_size_q[rsp_slot];
  assign rsp_raw  = slot_src_size_q[rsp_slot] == SIZE_RAW;
  assign rsp_take = rsp_valid && rsp_ready;

  // Decompressor in variant C, two compressors in variant U
  zf_miss_wb_codec u_codec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp_valid      (rsp_valid),
      .rsp_data       (rsp.data),
      .rsp_slot       (rsp_slot),
      .rsp_last       (rsp_last),
      .rsp_raw        (rsp_raw),
      .rsp_size       (slot_src_size_q[rsp_slot]),
      .rsp_lane       (slot_lane_q[rsp_slot]),
      .rsp_codec_ready(rsp_codec_ready),
      .rsp_to_buffer  (rsp_to_buffer),
      .buf_wr_en      (codec_wr_en),
      .buf_wr_addr    (codec_wr_addr),
      .buf_wr_data    (codec_wr_data),
      .image_wr_en    (image_wr_en),
      .image_wr_addr  (image_wr_addr),
      .image_wr_data  (image_wr_data),
      .done_valid     (codec_done),
      .done_slot      (codec_slot),
      .done_damaged   (codec_damaged),
      .done_resize    (codec_resize),
      .done_size      (codec_size),
      .busy           (codec_busy)
  );

  // Write the slot buffer, codec results first. Qualify ready with valid,
  // because the path choice reads the response ID, which is undefined between
  // responses.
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

  // Images of compressed write-backs, variant U only
  if (VARIANT == VARIANT_U) begin : g_image_buffer
    zf_ram_1r1w #(
        .DEPTH(WB_DATA_SLOTS * SEGS_PER_BLOCK),
        .WIDTH(SEG_W)
    ) u_image_buffer (
        .clk    (clk),
        .wr_en  (image_wr_en),
        .wr_addr(image_wr_addr),
        .wr_data(image_wr_data),
        .rd_en  (image_rd_en),
        .rd_addr({data_slot, issue_q}),
        .rd_data(image_rd_data)
    );
  end else begin : g_no_image_buffer
    assign image_rd_data = '0;

    // Variant C writes no image
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_image;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_image = ^{image_wr_en, image_wr_addr, image_wr_data, image_rd_en};
  end

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_damaged_q <= '0;
      slot_complete_q <= '0;
      slot_rel_pending_q <= '0;
    end else begin
      if (slot_load) begin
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
      for (int unsigned codec = 0; codec < READ_LANES; codec++) begin
        if (codec_done[codec]) begin
          slot_complete_q[codec_slot[codec]] <= 1'b1;
          if (codec_damaged[codec]) slot_damaged_q[codec_slot[codec]] <= 1'b1;
        end
      end
      if (release_valid && release_ready) slot_rel_pending_q[rel_pick] <= 1'b0;
      if (req_stage_free) slot_valid_q[req_slot_q] <= 1'b0;
      if (data_pop) slot_valid_q[data_slot] <= 1'b0;
    end
  end

  // Gate the slot and beat registers while no slot opens, no codec finishes
  // and no beat is read
  zf_clock_gate u_slot_gate (
      .clk_i        (clk),
      .enable_i     (open_take || wait_pop || (|codec_done) || data_read),
      .test_enable_i(1'b0),
      .clk_o        (slot_clk)
  );

  always_ff @(posedge slot_clk) begin
    if (slot_load) begin
      slot_entry_q[slot_pick] <= load_record.entry;
      slot_block_q[slot_pick] <= load_record.block;
      slot_src_size_q[slot_pick] <= load_record.size;
      slot_size_q[slot_pick] <= load_record.size;
      slot_ptrs_q[slot_pick] <= load_record.ptrs;
      slot_release_q[slot_pick] <= load_record.release_segs;
      slot_zero_q[slot_pick] <= load_record.size == '0;
      slot_image_q[slot_pick] <= 1'b0;
    end
    if (wait_push) wait_q[wait_tail_q] <= open_record;
    for (int unsigned codec = 0; codec < READ_LANES; codec++) begin
      if (codec_done[codec] && codec_resize[codec]) begin
        slot_size_q[codec_slot[codec]] <= codec_size[codec];
        slot_image_q[codec_slot[codec]] <= (codec_size[codec] != '0) &&
            (codec_size[codec] != SIZE_RAW);
      end
    end
  end

  // Port D reads done, the block may be released and stops being busy
  assign read_done_valid = rsp_take && rsp_last;

  // Segment release once every read has returned. A release that waits for
  // ready keeps its slot, because the two lanes finish their reads out of
  // slot order.
  assign rel_pick_vec = slot_rel_pending_q;
  assign rel_pick = rel_wait_q ? rel_wait_slot_q : lowest_slot(rel_pick_vec);
  assign release_valid = |slot_rel_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_wait_q <= 1'b0;
    end else begin
      rel_wait_q <= release_valid && !release_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid) rel_wait_slot_q <= rel_pick;
  end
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
      if (slot_load) slot_picked_q[slot_pick] <= 1'b0;
      if (pick_take) slot_picked_q[send_pick] <= 1'b1;
    end
  end

  // Register the request with the pick, so that it leaves from flops
  always_ff @(posedge clk) begin
    if (pick_take) begin
      req_slot_q  <= send_pick;
      req_block_q <= slot_block_q[send_pick];
      req_size_q  <= (VARIANT == VARIANT_C) ? SIZE_RAW : slot_size_q[send_pick];
      req_id_q    <= zf_xfer_id_t'(slot_entry_q[send_pick]);
    end
  end

  assign req_valid = req_valid_q;
  assign req.write = 1'b1;
  assign req.block = req_block_q;
  assign req.size = req_size_q;
  assign req.id = req_id_q;
  assign write_back_sent = req_fire;

  // Queue the slots with data in request order
  assign data_push = req_fire && req_beats != '0;
  assign data_pop = data_read && issue_last;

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

  // Read one beat per cycle, the next block right behind the last beat of the
  // previous one. An image is read from the image buffer, anything else from
  // the slot buffer. The slot frees as its last beat is read, because the W
  // register and the buffer's output register hold that beat until it is taken.
  assign data_slot = data_fifo_q[data_head_q];
  assign data_beats = (VARIANT == VARIANT_C) ? (SEG_IDX_W + 1)'(SEGS_PER_BLOCK) :
      (SEG_IDX_W + 1)'(slot_size_q[data_slot]);
  assign issue_last = (SEG_IDX_W + 1)'(issue_q) + 1'b1 == data_beats;
  assign data_read = (data_level_q != '0) && (!out_valid_q || wdata_ready);
  assign data_image = (VARIANT == VARIANT_U) && slot_image_q[data_slot];
  assign buf_rd_en = data_read && !data_image;
  assign image_rd_en = data_read && data_image;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (data_read) issue_q <= issue_last ? '0 : issue_q + 1'b1;
      if (data_read) begin
        out_valid_q <= 1'b1;
      end else if (wdata_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge slot_clk) begin
    if (data_read) begin
      out_last_q  <= issue_last;
      out_zero_q  <= slot_zero_q[data_slot];
      out_image_q <= data_image;
    end
  end

  assign wdata_valid = out_valid_q;
  assign wdata.data  = out_zero_q ? '0 : (out_image_q ? image_rd_data : buf_rd_data);
  assign wdata.last  = out_last_q;

  // Address table, held until the write response. In variant U a failed
  // write is logged by the memory-side store, so only variant C logs here.
  assign wresp_ready = !resp_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid <= '0;
      resp_err_q  <= 1'b0;
    end else begin
      table_valid <= (table_valid | ({WB_ADDR_ENTRIES{open_take}} &
          (WB_ADDR_ENTRIES'(1) << entry_pick))) & ~table_free;
      if (wresp_valid && wresp_ready && wresp.resp[1] && VARIANT == VARIANT_C) begin
        resp_err_q <= 1'b1;
      end else if (err_ready) begin
        resp_err_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge slot_clk) begin
    if (open_take) table_block[entry_pick] <= open_q.block;
  end

  always_ff @(posedge clk) begin
    if (wresp_valid && wresp_ready) begin
      resp_err_code_q  <= wresp.resp;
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
      err.detail = ERR_DETAIL_W'({CLASS_BLOCK_DATA, resp_err_code_q});
      err.addr   = block_base(resp_err_block_q);
    end else begin
      err.kind   = ERR_WRITE_BACK_DISCARDED;
      err.detail = '0;
      err.addr   = block_base(slot_block_q[req_slot_q]);
    end
  end

  assign slot_freed = req_stage_free || data_pop || (|table_free);
  assign busy = (|slot_valid_q) || (|table_valid) || codec_busy;

  // Victims still to be read through port D, compressed, released or
  // discarded. In variant U every slot also counts until the memory-side store
  // takes it, because the store then reads and writes metadata for it.
  assign work_left = (wait_level_q != '0) || codec_busy ||
      (|(slot_valid_q & (~slot_complete_q | slot_rel_pending_q | slot_damaged_q))) ||
      (VARIANT == VARIANT_U && (|slot_valid_q));

  // Count the slots that evictions can take without waiting for a write-back
  // to leave
  always_comb begin
    free_count = '0;
    for (int unsigned s = 0; s < WB_DATA_SLOTS; s++) begin
      free_count = free_count + (WB_SLOT_W + 1)'(!slot_valid_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_room_q <= '0;
    end else begin
      slot_room_q <= (ROOM_W'(free_count) > ROOM_W'(wait_level_q)) ?
          (WB_SLOT_W + 1)'(ROOM_W'(free_count) - ROOM_W'(wait_level_q)) : '0;
    end
  end

  assign slot_room = slot_room_q;

  // Read responses carry no correction report here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{rsp.write, rsp.corrected, rsp.id, wresp.id, open_q};

endmodule
