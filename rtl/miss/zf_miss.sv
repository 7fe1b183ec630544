// Miss engine

module zf_miss
  import zf_pkg::*;
#(
    localparam int unsigned ROW_W = MSHR_W + 1,
    localparam int unsigned SECTOR_W = SECTOR_SEGS * SEG_W
) (
    input logic clk,
    input logic rst_n,

    zf_tag_miss_if.miss    tag,
    zf_up_miss_if.miss     up,
    zf_alloc_if.client     alloc,
    zf_data_port_if.client install_port,
    zf_data_port_if.client evict_port,
    zf_xfer_if.miss        xfer,
    zf_ctrl_if.unit        ctrl,

    // Retry event for replayed installs, from the tag pipeline
    input logic install_wake
);

  localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1);

  // Read misses that may be answered ahead of their installs. A raw miss
  // stream at the DRAM rate keeps four ahead on average, so one more is
  // allowed to keep it unheld.
  localparam int unsigned PACE_LIMIT = 5;

  // Fill installs that may be left behind the last answer. Four end within
  // the idle window even when each walks a full chain for its victim. In
  // variant U any install may evict a dirty block whose metadata the store
  // then reads at the memory's latency, so none may be left.
  localparam int unsigned INSTALL_WINDOW = (VARIANT == VARIANT_C) ? 4 : 0;
  localparam int unsigned LEFT_W = $clog2(MSHRS + 1);

  // Open stage
  logic                                                     open_q_valid;
  zf_mshr_open_t                                            open_q;
  logic                                                     open_advance;
  logic                                                     open_is_wb;
  logic                                                     mshr_accept;
  zf_retry_e                                                mshr_retry;
  zf_mshr_idx_t                                             mshr_index;
  logic                                                     wb_accept;
  zf_wb_entry_t                                             wb_entry;

  // MSHR file
  logic            [           MSHRS-1:0]                   mshr_valid;
  zf_block_addr_t  [           MSHRS-1:0]                   mshr_block;
  logic            [ WB_ADDR_ENTRIES-1:0]                   table_valid;
  zf_block_addr_t  [ WB_ADDR_ENTRIES-1:0]                   table_block;
  logic            [ WB_ADDR_ENTRIES-1:0]                   table_free;
  logic                                                     fill_req_valid;
  logic                                                     fill_req_ready;
  zf_xfer_req_t                                             fill_req;
  logic                                                     fill_beat_valid;
  zf_mshr_idx_t                                             fill_beat_mshr;
  logic                                                     fill_beat_last;
  logic                                                     fill_beat_error;
  logic                                                     fill_fail_valid;
  zf_mshr_idx_t                                             fill_fail_mshr;
  logic                                                     block_beat_valid;
  logic            [           MSHRS-1:0]                   write_ready;
  logic                                                     write_start;
  zf_mshr_idx_t                                             write_start_mshr;
  logic                                                     write_done;
  zf_mshr_idx_t                                             write_done_mshr;
  zf_seg_ptrs_t    [           MSHRS-1:0]                   new_ptrs;
  logic            [           MSHRS-1:0]                   walk_pending;
  logic                                                     finish_valid;
  logic                                                     finish_answer;
  zf_mshr_idx_t                                             finish_mshr;
  zf_req_idx_t     [           MSHRS-1:0][MSHR_TARGETS-1:0] target_req;
  logic            [           MSHRS-1:0][MSHR_TARGETS-1:0] target_write;
  logic            [           MSHRS-1:0][MSHR_TARGETS-1:0] target_sector;
  logic            [           MSHRS-1:0][     COUNT_W-1:0] target_count;
  logic            [           MSHRS-1:0][     COUNT_W-1:0] target_walked;
  logic            [           MSHRS-1:0]                   resv_granted;
  logic            [           MSHRS-1:0]                   fill_failed;
  logic            [           MSHRS-1:0]                   fill_counted;
  logic            [         WB_SLOT_W:0]                   slot_room;
  zf_resp_e        [           MSHRS-1:0]                   fill_resp_q;
  logic            [           MSHRS-1:0]                   crit_sector;
  logic            [           MSHRS-1:0]                   walk_step;
  logic            [           MSHRS-1:0]                   walk_dirty;
  logic            [           MSHRS-1:0]                   read_step;
  logic            [           MSHRS-1:0]                   finish_step;
  logic                                                     free_valid;
  zf_mshr_idx_t                                             free_mshr;
  zf_mshr_idx_t                                             fill_mshr;
  logic                                                     install_retry;

  // Fill buffer ports
  logic                                                     walk_rd_req;
  logic            [           ROW_W-1:0]                   walk_rd_row;
  logic                                                     walk_rd_grant;
  logic                                                     inst_rd_req;
  logic            [           ROW_W-1:0]                   inst_rd_row;
  logic                                                     inst_rd_grant;
  logic                                                     walk_wr_req;
  logic            [           ROW_W-1:0]                   walk_wr_row;
  logic            [        SECTOR_W-1:0]                   walk_wr_data;
  logic                                                     fill_wr_req;
  logic            [MSHR_W+SEG_IDX_W-1:0]                   fill_wr_addr;
  zf_seg_data_t                                             fill_wr_data;
  logic                                                     fb_rd_en;
  logic            [           ROW_W-1:0]                   fb_rd_row;
  logic            [        SECTOR_W-1:0]                   fb_rd_data;
  logic            [     SECTOR_SEGS-1:0]                   fb_wr_en;
  logic            [     SECTOR_SEGS-1:0][       ROW_W-1:0] fb_wr_row;
  zf_seg_data_t    [     SECTOR_SEGS-1:0]                   fb_wr_data;
  logic                                                     block_grant;
  logic                                                     fill_grant;
  logic                                                     block_bank;
  logic                                                     fill_bank;
  logic                                                     walk_done_valid;
  logic                                                     walk_done_ready;
  zf_target_done_t                                          walk_done;
  logic                                                     finish_done_valid;
  logic                                                     finish_done_ready;
  zf_target_done_t                                          finish_done;
  logic                                                     finish_done_pick;
  logic                                                     finish_done_hold_q;
  logic                                                     wb_read_done_valid;
  logic                                                     wb_done_valid;

  // Shared channels
  logic                                                     wb_req_valid;
  logic                                                     wb_req_ready;
  zf_xfer_req_t                                             wb_req;
  logic                                                     req_turn_q;
  logic                                                     req_pick_wb;
  logic                                                     req_wb_hold_q;
  logic                                                     req_fill_hold_q;
  logic                                                     walk_rel_valid;
  logic                                                     walk_rel_ready;
  zf_seg_free_t                                             walk_rel;
  logic                                                     wb_rel_valid;
  logic                                                     rel_pick_wb;
  logic                                                     rel_wb_hold_q;
  logic                                                     wb_rel_ready;
  zf_seg_free_t                                             wb_rel;
  logic                                                     walk_err_valid;
  logic                                                     walk_err_ready;
  zf_err_event_t                                            walk_err;
  logic                                                     wb_err_valid;
  logic                                                     wb_err_ready;
  zf_err_event_t                                            wb_err;
  logic                                                     slot_freed;
  logic                                                     write_back_sent;
  logic                                                     wb_busy;
  logic                                                     wb_work_left;
  logic            [           MSHRS-1:0]                   install_left;
  logic            [           MSHRS-1:0]                   release_left;
  logic            [          LEFT_W-1:0]                   installs_left;
  logic            [          LEFT_W-1:0]                   install_room;

  // Register each open and answer it one cycle later
  assign open_advance = open_q_valid && (!tag.open_resp_valid || tag.open_resp_ready);
  assign tag.open_ready = !open_q_valid || open_advance;
  assign open_is_wb = open_q.kind == OPEN_WRITE_BACK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q_valid <= 1'b0;
      tag.open_resp_valid <= 1'b0;
    end else begin
      if (tag.open_valid && tag.open_ready) begin
        open_q_valid <= 1'b1;
      end else if (open_advance) begin
        open_q_valid <= 1'b0;
      end
      if (open_advance) begin
        tag.open_resp_valid <= 1'b1;
      end else if (tag.open_resp_ready) begin
        tag.open_resp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag.open_valid && tag.open_ready) open_q <= tag.open;
    if (open_advance) begin
      tag.open_resp.accepted <= open_is_wb ? wb_accept : mshr_accept;
      tag.open_resp.retry <= open_is_wb ? RETRY_WRITE_BACK : mshr_retry;
      tag.open_resp.mshr <= mshr_index;
      tag.open_resp.wb_entry <= wb_entry;
    end
  end

  zf_miss_cam u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .query_valid     (tag.query_valid),
      .query           (tag.query),
      .query_resp_valid(tag.query_resp_valid),
      .query_resp      (tag.query_resp),
      .mshr_valid      (mshr_valid),
      .mshr_block      (mshr_block),
      .table_valid     (table_valid),
      .table_block     (table_block)
  );

  // Block data from the read-path decompressor
  assign tag.block_data_ready = block_grant;
  assign block_beat_valid = tag.block_data_valid && block_grant;

  zf_miss_mshr u_mshr (
      .clk               (clk),
      .rst_n             (rst_n),
      .open_pending      (open_q_valid),
      .open_apply        (open_advance && !open_is_wb),
      .open_q            (open_q),
      .open_accept       (mshr_accept),
      .open_retry        (mshr_retry),
      .open_mshr         (mshr_index),
      .table_valid       (table_valid),
      .table_block       (table_block),
      .table_free        (table_free),
      .fill_req_valid    (fill_req_valid),
      .fill_req_ready    (fill_req_ready),
      .fill_req          (fill_req),
      .fill_beat_valid   (fill_beat_valid),
      .fill_beat_mshr    (fill_beat_mshr),
      .fill_beat_last    (fill_beat_last),
      .fill_beat_error   (fill_beat_error),
      .fill_fail_valid   (fill_fail_valid),
      .fill_fail_mshr    (fill_fail_mshr),
      .block_beat_valid  (block_beat_valid),
      .block_beat_mshr   (tag.block_data.mshr),
      .block_beat_error  (tag.block_data.error),
      .reserve_valid     (alloc.reserve_valid),
      .reserve_ready     (alloc.reserve_ready),
      .reserve           (alloc.reserve),
      .grant_valid       (alloc.grant_valid),
      .grant_ready       (alloc.grant_ready),
      .grant             (alloc.grant),
      .write_ready       (write_ready),
      .write_start       (write_start),
      .write_start_mshr  (write_start_mshr),
      .write_done        (write_done),
      .write_done_mshr   (write_done_mshr),
      .new_ptrs          (new_ptrs),
      .install_valid     (tag.install_valid),
      .install_ready     (tag.install_ready),
      .install           (tag.install),
      .install_resp_valid(tag.install_resp_valid),
      .install_resp_ready(tag.install_resp_ready),
      .install_resp      (tag.install_resp),
      .install_retry     (install_retry),
      .walk_pending      (walk_pending),
      .finish_valid      (finish_valid),
      .finish_answer     (finish_answer),
      .finish_mshr       (finish_mshr),
      .target_req        (target_req),
      .target_write      (target_write),
      .target_sector     (target_sector),
      .target_count      (target_count),
      .target_walked     (target_walked),
      .resv_granted      (resv_granted),
      .fill_failed       (fill_failed),
      .fill_counted      (fill_counted),
      .install_left      (install_left),
      .release_left      (release_left),
      .walk_step         (walk_step),
      .walk_dirty        (walk_dirty),
      .free_valid        (free_valid),
      .free_mshr         (free_mshr),
      .mshr_valid        (mshr_valid),
      .mshr_block        (mshr_block)
  );

  zf_miss_walk #(
      .PACE_LIMIT(PACE_LIMIT)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .walk_pending   (walk_pending),
      .target_req     (target_req),
      .target_write   (target_write),
      .target_sector  (target_sector),
      .target_walked  (target_walked),
      .fill_counted   (fill_counted),
      .resv_granted   (resv_granted),
      .slot_room      (slot_room),
      .walk_step      (read_step),
      .walk_dirty     (walk_dirty),
      .fb_rd_req      (walk_rd_req),
      .fb_rd_row      (walk_rd_row),
      .fb_rd_grant    (walk_rd_grant),
      .fb_rd_data     (fb_rd_data),
      .fb_wr_req      (walk_wr_req),
      .fb_wr_row      (walk_wr_row),
      .fb_wr_data     (walk_wr_data),
      .fb_wr_grant    (walk_wr_req),
      .wbuf_req_valid (up.wbuf_req_valid),
      .wbuf_req_ready (up.wbuf_req_ready),
      .wbuf_req       (up.wbuf_req),
      .wbuf_data_valid(up.wbuf_data_valid),
      .wbuf_data_ready(up.wbuf_data_ready),
      .wbuf_data      (up.wbuf_data),
      .fill_valid     (up.fill_valid),
      .fill_ready     (up.fill_ready),
      .fill           (up.fill),
      .fill_mshr      (fill_mshr),
      .done_valid     (walk_done_valid),
      .done_ready     (walk_done_ready),
      .done           (walk_done)
  );

  zf_miss_finish u_finish (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (finish_valid),
      .pick_answer  (finish_answer),
      .pick         (finish_mshr),
      .target_req   (target_req),
      .target_write (target_write),
      .target_count (target_count),
      .target_walked(target_walked),
      .resv_granted (resv_granted),
      .fill_failed  (fill_failed),
      .fill_resp    (fill_resp_q),
      .new_ptrs     (new_ptrs),
      .mshr_block   (mshr_block),
      .finish_step  (finish_step),
      .free_valid   (free_valid),
      .free_mshr    (free_mshr),
      .done_valid   (finish_done_valid),
      .done_ready   (finish_done_ready),
      .done         (finish_done),
      .release_valid(walk_rel_valid),
      .release_ready(walk_rel_ready),
      .release_segs (walk_rel),
      .err_valid    (walk_err_valid),
      .err_ready    (walk_err_ready),
      .err          (walk_err)
  );

  assign walk_step = read_step | finish_step;

  // Target answers, read answers first unless a completion answer is waiting
  assign finish_done_pick = finish_done_valid && (finish_done_hold_q || !walk_done_valid);
  assign up.target_done_valid = walk_done_valid || finish_done_valid;
  assign up.target_done = finish_done_pick ? finish_done : walk_done;
  assign walk_done_ready = up.target_done_ready && !finish_done_pick;
  assign finish_done_ready = up.target_done_ready && finish_done_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_done_hold_q <= 1'b0;
    end else begin
      finish_done_hold_q <= finish_done_pick && !up.target_done_ready;
    end
  end

  zf_miss_install u_install (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_ready     (write_ready),
      .new_ptrs        (new_ptrs),
      .write_start     (write_start),
      .write_start_mshr(write_start_mshr),
      .write_done      (write_done),
      .write_done_mshr (write_done_mshr),
      .evict_cmd_valid (evict_port.cmd_valid),
      .evict_cmd_bank  (evict_port.cmd.ptr.bank),
      .fb_rd_req       (inst_rd_req),
      .fb_rd_row       (inst_rd_row),
      .fb_rd_grant     (inst_rd_grant),
      .fb_rd_data      (fb_rd_data),
      .cmd_valid       (install_port.cmd_valid),
      .cmd_ready       (install_port.cmd_ready),
      .cmd             (install_port.cmd),
      .rsp_valid       (install_port.rsp_valid),
      .rsp_ready       (install_port.rsp_ready),
      .rsp             (install_port.rsp)
  );

  // Critical sector of the first target, for compressed fills
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) crit_sector[m] = target_sector[m][0];
  end

  zf_miss_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .rdata_valid    (xfer.rdata_valid),
      .rdata_ready    (xfer.rdata_ready),
      .rdata          (xfer.rdata),
      .crit_sector    (crit_sector),
      .fb_wr_req      (fill_wr_req),
      .fb_wr_addr     (fill_wr_addr),
      .fb_wr_data     (fill_wr_data),
      .fb_wr_grant    (fill_grant),
      .fill_beat_valid(fill_beat_valid),
      .fill_beat_mshr (fill_beat_mshr),
      .fill_beat_last (fill_beat_last),
      .fill_beat_error(fill_beat_error),
      .fill_fail_valid(fill_fail_valid),
      .fill_fail_mshr (fill_fail_mshr)
  );

  // Keep the response of a failed fill beat for the error log. Variant U logs
  // failed fills in the memory-side store.
  if (VARIANT == VARIANT_C) begin : g_fill_resp
    always_ff @(posedge clk) begin
      if (xfer.rdata_valid && xfer.rdata_ready && xfer.rdata.resp[1]) begin
        fill_resp_q[zf_mshr_idx_t'(xfer.rdata.id)] <= xfer.rdata.resp;
      end
    end
  end else begin : g_no_fill_resp
    assign fill_resp_q = '{default: RESP_OKAY};
  end

  // Fill buffer read port, port B writer first. It reads at most two sectors
  // per four cycles, so the walker still gets every other cycle.
  assign inst_rd_grant = inst_rd_req;
  assign walk_rd_grant = walk_rd_req && !inst_rd_req;
  assign fb_rd_en = walk_rd_req || inst_rd_req;
  assign fb_rd_row = inst_rd_req ? inst_rd_row : walk_rd_row;

  // Write ports per bank: merges, then blocks from the tag pipeline, then fills
  assign block_bank = tag.block_data.seg[0];
  assign fill_bank = fill_wr_addr[0];
  assign block_grant = !walk_wr_req;
  assign fill_grant = !walk_wr_req && !(tag.block_data_valid && block_bank == fill_bank);

  always_comb begin
    for (int unsigned bank = 0; bank < SECTOR_SEGS; bank++) begin
      fb_wr_en[bank]   = 1'b0;
      fb_wr_row[bank]  = walk_wr_row;
      fb_wr_data[bank] = walk_wr_data[bank*SEG_W+:SEG_W];
      if (walk_wr_req) begin
        fb_wr_en[bank] = 1'b1;
      end else if (tag.block_data_valid && block_bank == bank[0]) begin
        fb_wr_en[bank]   = 1'b1;
        fb_wr_row[bank]  = {tag.block_data.mshr, tag.block_data.seg[SEG_IDX_W-1]};
        fb_wr_data[bank] = tag.block_data.data;
      end else if (fill_wr_req && fill_bank == bank[0]) begin
        fb_wr_en[bank]   = 1'b1;
        fb_wr_row[bank]  = {fill_wr_addr[SEG_IDX_W+:MSHR_W], fill_wr_addr[SEG_IDX_W-1]};
        fb_wr_data[bank] = fill_wr_data;
      end
    end
  end

  // One bank per half sector, so a sector reads in one access
  for (genvar bank = 0; bank < SECTOR_SEGS; bank++) begin : g_fill_bank
    zf_ram_1r1w #(
        .DEPTH(MSHRS * SEGS_PER_BLOCK / SECTOR_SEGS),
        .WIDTH(SEG_W)
    ) u_fill_buffer (
        .clk    (clk),
        .wr_en  (fb_wr_en[bank]),
        .wr_addr(fb_wr_row[bank]),
        .wr_data(fb_wr_data[bank]),
        .rd_en  (fb_rd_en),
        .rd_addr(fb_rd_row),
        .rd_data(fb_rd_data[bank*SEG_W+:SEG_W])
    );
  end

  zf_miss_wb u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_apply     (open_advance && open_is_wb),
      .open_q         (open_q),
      .open_accept    (wb_accept),
      .open_entry     (wb_entry),
      .table_valid    (table_valid),
      .table_block    (table_block),
      .table_free     (table_free),
      .cmd_valid      (evict_port.cmd_valid),
      .cmd_ready      (evict_port.cmd_ready),
      .cmd            (evict_port.cmd),
      .rsp_valid      (evict_port.rsp_valid),
      .rsp_ready      (evict_port.rsp_ready),
      .rsp            (evict_port.rsp),
      .req_valid      (wb_req_valid),
      .req_ready      (wb_req_ready),
      .req            (wb_req),
      .wdata_valid    (xfer.wdata_valid),
      .wdata_ready    (xfer.wdata_ready),
      .wdata          (xfer.wdata),
      .wresp_valid    (xfer.wresp_valid),
      .wresp_ready    (xfer.wresp_ready),
      .wresp          (xfer.wresp),
      .release_valid  (wb_rel_valid),
      .release_ready  (wb_rel_ready),
      .release_segs   (wb_rel),
      .err_valid      (wb_err_valid),
      .err_ready      (wb_err_ready),
      .err            (wb_err),
      .read_done_valid(wb_read_done_valid),
      .slot_freed     (slot_freed),
      .write_back_sent(write_back_sent),
      .busy           (wb_busy),
      .work_left      (wb_work_left),
      .slot_room      (slot_room)
  );

  // Transfer requests, fills and write-backs take turns. A request that waits
  // for ready keeps the channel, so the payload holds.
  assign req_pick_wb = wb_req_valid && !req_fill_hold_q &&
      (req_wb_hold_q || !fill_req_valid || req_turn_q);
  assign xfer.req_valid = fill_req_valid || wb_req_valid;
  assign xfer.req = req_pick_wb ? wb_req : fill_req;
  assign wb_req_ready = req_pick_wb && xfer.req_ready;
  assign fill_req_ready = !req_pick_wb && xfer.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_turn_q <= 1'b0;
      req_wb_hold_q <= 1'b0;
      req_fill_hold_q <= 1'b0;
    end else begin
      if (xfer.req_valid && xfer.req_ready) req_turn_q <= !req_pick_wb;
      req_wb_hold_q   <= req_pick_wb && !xfer.req_ready;
      req_fill_hold_q <= !req_pick_wb && fill_req_valid && !xfer.req_ready;
    end
  end

  // Segment releases, reservation returns first. A write-back release that
  // waits for ready keeps the channel, so the payload holds.
  assign rel_pick_wb = wb_rel_valid && (rel_wb_hold_q || !walk_rel_valid);
  assign alloc.free_valid = walk_rel_valid || wb_rel_valid;
  assign alloc.free = rel_pick_wb ? wb_rel : walk_rel;
  assign walk_rel_ready = alloc.free_ready && !rel_pick_wb;
  assign wb_rel_ready = alloc.free_ready && rel_pick_wb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_wb_hold_q <= 1'b0;
    end else begin
      rel_wb_hold_q <= rel_pick_wb && !alloc.free_ready;
    end
  end

  // Error log
  assign ctrl.errlog_valid = walk_err_valid || wb_err_valid;
  assign ctrl.errlog = walk_err_valid ? walk_err : wb_err;
  assign walk_err_ready = ctrl.errlog_ready;
  assign wb_err_ready = ctrl.errlog_ready && !walk_err_valid;

  // Tell the tag pipeline which MSHR freed, a cycle later, so that the hold of
  // a store-back or growth that freed without an install ends
  always_ff @(posedge clk) begin
    if (!rst_n) tag.mshr_free_valid <= 1'b0;
    else tag.mshr_free_valid <= free_valid;
  end

  always_ff @(posedge clk) begin
    if (free_valid) tag.mshr_free <= free_mshr;
  end

  // Wake-ups
  always_comb begin
    up.wake = '0;
    up.wake[RETRY_NO_MSHR] = free_valid;
    up.wake[RETRY_TARGETS_FULL] = free_valid;
    // A refused second write-back waits for the response, not for a slot
    up.wake[RETRY_WRITE_BACK] = slot_freed || wb_done_valid;
    up.wake[RETRY_REPLAY] = free_valid;
  end

  assign wb_done_valid = xfer.wresp_valid && xfer.wresp_ready;

  // A replayed install is retried when a block may have stopped being busy or a
  // write-back slot may have freed: the tag pipeline's wake, an MSHR free, the
  // end of a port D read, a freed slot or a write response
  assign install_retry = install_wake || free_valid || wb_read_done_valid || slot_freed ||
      wb_done_valid;

  // Initialization needs no RAM clear, so report it a cycle after reset
  logic init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  // Installs left behind the last answer, within the free write-back slots so
  // that no victim of theirs waits for memory
  always_comb begin
    installs_left = '0;
    for (int unsigned m = 0; m < MSHRS; m++) installs_left = installs_left + LEFT_W'(install_left[m]);
  end

  // In variant U the window is zero, so the compare is constant there
  /* verilator lint_off UNSIGNED */
  assign install_room = (LEFT_W'(slot_room) < LEFT_W'(INSTALL_WINDOW)) ? LEFT_W'(slot_room) :
      LEFT_W'(INSTALL_WINDOW);
  /* verilator lint_on UNSIGNED */

  // Status and counters
  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = init_done_q;
    ctrl.status.mshrs_empty = !(|mshr_valid);
    ctrl.status.fills_unwritten = (|write_ready) || install_port.cmd_valid;
    ctrl.status.drained = !(|mshr_valid) && !wb_busy;
    ctrl.status.work_left = (installs_left > install_room) || (|release_left) || wb_work_left;
    ctrl.count = '0;
    ctrl.count[CNT_WRITE_BACKS] = COUNT_STEP_W'(write_back_sent);
    ctrl.count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(wb_err_valid && wb_err_ready &&
        wb_err.kind == ERR_WRITE_BACK_DISCARDED);
  end

  // Configuration and commands are not used by the miss engine
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{ctrl.cfg, ctrl.cmd, open_q.sector, fill_mshr};

endmodule
