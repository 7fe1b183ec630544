// Tag pipeline hit data commands on port A

module zf_tag_pipe_data
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs from the pointer stage
    input  logic       job_valid,
    output logic       job_ready,
    input  zf_tp_job_t job,
    input  logic       job_queue_empty,

    // Store-back answers of compressed read hits, in job order
    input logic          answer_push,
    input zf_tp_answer_t answer,

    // Raw read hit from the write stage, taken only while the unit and its queue are idle
    input  logic       fast_select,
    input  logic       fast_ready,
    input  logic       fast_clean,
    input  zf_tp_job_t fast_job,
    output logic       fast_taken,

    // Data port A
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_data_cmd_t cmd,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  zf_data_rsp_t rsp,

    // Write buffer
    output logic          wbuf_req_valid,
    input  logic          wbuf_req_ready,
    output zf_wbuf_req_t  wbuf_req,
    input  logic          wbuf_data_valid,
    output logic          wbuf_data_ready,
    input  zf_wbuf_data_t wbuf_data,

    // Read buffer and fill buffer
    output logic          hit_data_valid,
    input  logic          hit_data_ready,
    output zf_rbuf_beat_t hit_data,
    output logic          block_data_valid,
    input  logic          block_data_ready,
    output zf_fill_beat_t block_data,

    // Write hit done, data commands of a hit slot done
    output logic                         write_done,
    output zf_req_idx_t                  write_done_req,
    output logic                         write_done_error,
    output logic        [ HIT_SLOTS-1:0] slot_done,

    // Damaged word left poisoned by a masked write, one event per segment
    output logic          write_err_valid,
    input  logic          write_err_ready,
    output zf_err_event_t write_err,

    // Compressed block with a damaged segment or format error, to be dropped
    output logic      drop_valid,
    input  logic      drop_ready,
    output zf_tp_op_t drop_op,

    output logic idle
);

  typedef enum logic [2:0] {
    JOB_IDLE  = 3'd0,
    JOB_READS = 3'd1,
    JOB_WREQ  = 3'd2,
    JOB_WDATA = 3'd3,
    JOB_DCMD  = 3'd4
  } job_state_e;

  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned ANSWER_DEPTH = 8;
  localparam int unsigned WRITE_DEPTH = TRACK_DEPTH / SECTOR_SEGS;

  job_state_e                               state_q;
  zf_tp_job_t                               job_q;
  logic         [          SEG_COUNT_W-1:0] issued_q;
  logic         [          SEG_COUNT_W-1:0] total;
  logic                                     wreq_beat_q;
  logic                                     wdata_count_q;
  logic                                     write_error_q;
  zf_data_id_t                              id_q;
  zf_seg_idx_t                              read_seg;
  logic                                     read_beat;

  // Response tracking
  logic                                     track_push;
  zf_tp_track_t                             track_in;
  logic                                     track_valid;
  logic                                     track_pop;
  zf_tp_track_t                             track_head;
  logic         [$clog2(TRACK_DEPTH+1)-1:0] track_space;

  // Blocks of the writes with responses outstanding
  logic                                     wblock_push;
  logic                                     wblock_valid;
  zf_block_addr_t                           wblock_head;
  logic         [$clog2(WRITE_DEPTH+1)-1:0] wblock_space;
  logic                                     wack_damaged;

  // Decompressor
  logic                                     first_dcmd;
  zf_tp_job_t                               dcmd_job;
  logic                                     dcmd_valid;
  logic                                     dcmd_ready;
  logic                                     dcmd_fire;
  zf_tp_dtag_t                              dcmd_tag;
  logic                                     seg_valid;
  logic                                     seg_ready;
  logic                                     dout_valid;
  logic                                     dout_ready;
  zf_seg_data_t                             dout_data;
  logic         [                      1:0] dout_index;
  logic                                     dout_last;
  logic                                     dout_error;
  logic         [               DTAG_W-1:0] dout_tag_bits;
  zf_tp_dtag_t                              dout_tag;
  logic                                     dout_rbuf;
  logic                                     dout_fill;
  zf_mshr_idx_t                             dout_mshr;
  logic                                     answer_wait;
  logic                                     answer_valid;
  zf_tp_answer_t                            answer_head;
  logic                                     answer_pop;
  logic         [$clog2(ANSWER_DEPTH+1)-1:0] answer_space;
  logic         [                      1:0] dout_count_q;
  logic                                     raw_beat;
  logic                                     hit_done_q;
  logic                                     block_done_q;
  logic                                     hit_shown_q;
  logic                                     block_shown_q;
  logic                                     error_q;
  logic                                     beat_started;
  logic                                     beat_open;
  logic                                     shown_error;
  logic                                     dec_hit_valid;
  logic                                     hit_side_done;
  logic                                     block_side_done;

  // Decompressor jobs in order, numbered by their place in the queue, and the damage seen
  // in the segments of each
  localparam int unsigned DJOB_DEPTH = DECOMP_JOBS;
  logic                                     djob_push;
  logic                                     djob_valid;
  zf_tp_job_t                               djob_head;
  logic         [$clog2(DJOB_DEPTH+1)-1:0]  djob_space;
  logic                                     djob_pop;
  logic         [         DECOMP_SEQ_W-1:0] push_seq_q;
  logic         [         DECOMP_SEQ_W-1:0] pop_seq_q;
  logic         [         DECOMP_SEQ_W-1:0] job_seq_q;
  logic                                     seg_damaged;
  logic         [           DJOB_DEPTH-1:0] damaged_q;
  zf_seg_ptr_t  [           DJOB_DEPTH-1:0] damaged_ptr_q;
  logic                                     beat_error;
  logic                                     drop_pending_q;
  zf_tp_op_t                                drop_op_q;
  logic                                     out_hold;
  logic                                     start_valid;
  zf_tp_job_t                               start_job;
  logic                                     fast_pick;
  logic                                     first_read_sel;
  logic                                     first_dcmd_sel;
  logic                                     track_room;
  logic                                     fast_send;

  assign idle = state_q == JOB_IDLE && !track_valid && !djob_valid && !answer_valid;
  assign fast_taken = fast_ready && fast_clean && state_q == JOB_IDLE && job_queue_empty;
  // Steer the fast job by its flops alone, because its valid comes late. No queued job can start
  // while the fast job is selected, as the queue is empty and a late pointer read of the write
  // stage keeps the early read, and so the fast job, away.
  assign fast_pick = fast_select && state_q == JOB_IDLE && job_queue_empty;
  assign start_job = fast_pick ? fast_job : job;
  assign start_valid = fast_taken || job_valid;
  // A compressed job is never the fast job, so its start leaves out the fast hit's late valid
  assign first_dcmd = state_q == JOB_IDLE && job_valid &&
      start_job.kind inside {JOB_COMP_READ, JOB_GROWTH};
  assign job_ready = state_q == JOB_IDLE;

  // Choose the first command of a job by its kind alone and gate only its valid, so that the
  // command's fields do not wait for the late valid of the job
  assign first_read_sel = state_q == JOB_IDLE && start_job.kind == JOB_RAW_READ;
  assign first_dcmd_sel = state_q == JOB_IDLE && start_job.kind inside {JOB_COMP_READ, JOB_GROWTH};
  assign track_room = track_space != '0;

  // Send the fast hit's first read before its pointer check is known, because the check comes
  // late from the pointer RAM. A read sent with a damaged pointer has its response dropped, and
  // the hit goes through the job queue with the corrected pointers.
  assign fast_send = fast_ready && state_q == JOB_IDLE && job_queue_empty && track_room;

  assign total = (job_q.kind == JOB_RAW_READ) ? SEG_COUNT_W'(SECTOR_SEGS) : used_ptrs(job_q.size);

  // Reads: the critical segment of the sector first for a raw hit
  assign read_beat = (job_q.kind == JOB_RAW_READ) ? job_q.critical ^ issued_q[0] : 1'b0;
  assign read_seg = (job_q.kind == JOB_RAW_READ) ? {job_q.sector, read_beat} : SEG_IDX_W'(issued_q);

  always_comb begin
    cmd_valid = 1'b0;
    cmd = '0;
    cmd.id = id_q;
    track_in = '0;
    track_in.req = job_q.req;
    track_in.hit_slot = job_q.hit_slot;
    wbuf_data_ready = 1'b0;
    if (first_read_sel) begin
      // Send the critical segment of a raw read hit in the cycle its job arrives
      cmd_valid = (job_valid && track_room) || fast_send;
      cmd.ptr = start_job.ptrs[{start_job.sector, start_job.critical}];
      track_in.req = start_job.req;
      track_in.hit_slot = start_job.hit_slot;
      track_in.route = (fast_pick && !fast_clean) ? ROUTE_DROP : ROUTE_RBUF;
      track_in.beat = start_job.critical;
    end else if (first_dcmd_sel) begin
      // Send the first segment of a compressed block with its decompressor command
      cmd_valid = job_valid && dcmd_fire && used_ptrs(start_job.size) != '0 &&
          track_space != '0;
      cmd.ptr = start_job.ptrs[0];
      track_in.req = start_job.req;
      track_in.hit_slot = start_job.hit_slot;
      track_in.route = ROUTE_DECOMP;
      track_in.last = used_ptrs(start_job.size) == SEG_COUNT_W'(1);
      track_in.seq = push_seq_q;
    end else if (state_q == JOB_READS) begin
      cmd_valid = track_space != '0;
      cmd.ptr = job_q.ptrs[read_seg];
      track_in.route = (job_q.kind == JOB_RAW_READ) ? ROUTE_RBUF : ROUTE_DECOMP;
      track_in.beat = read_beat;
      track_in.last = issued_q + 1'b1 == total;
      track_in.seq = job_seq_q;
    end else if (state_q == JOB_WDATA) begin
      cmd_valid = wbuf_data_valid && track_space != '0;
      wbuf_data_ready = cmd_ready && track_space != '0;
      cmd.write = 1'b1;
      cmd.ptr = job_q.ptrs[{job_q.sector, wbuf_data.beat[0]}];
      cmd.mask = wbuf_data.strb;
      cmd.data = wbuf_data.data;
      track_in.route = ROUTE_WACK;
      track_in.beat = wbuf_data.beat[0];
      track_in.last = wdata_count_q;
    end
    track_in.ptr = cmd.ptr;
  end

  assign track_push = cmd_valid && cmd_ready;

  assign wbuf_req_valid = state_q == JOB_WREQ;
  assign wbuf_req.req = job_q.req;
  assign wbuf_req.beat = SECTOR_SEG_W'(wreq_beat_q);

  // A compressed job sends its decompressor command in the cycle it arrives, or waits for it
  assign dcmd_job = first_dcmd ? start_job : job_q;
  assign dcmd_valid = (first_dcmd || state_q == JOB_DCMD) && djob_space != '0;
  assign dcmd_fire = dcmd_valid && dcmd_ready;
  assign dcmd_tag.req = dcmd_job.req;
  assign dcmd_tag.to_rbuf = dcmd_job.kind == JOB_COMP_READ;
  assign dcmd_tag.to_fill = dcmd_job.kind == JOB_GROWTH;
  assign dcmd_tag.answer = dcmd_job.kind == JOB_COMP_READ;
  assign dcmd_tag.mshr = dcmd_job.mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= JOB_IDLE;
      id_q <= '0;
    end else begin
      if (track_push) id_q <= id_q + 1'b1;
      unique case (state_q)
        JOB_IDLE: begin
          if (start_valid) begin
            unique case (start_job.kind)
              JOB_RAW_READ: state_q <= JOB_READS;
              JOB_RAW_WRITE: state_q <= JOB_WREQ;
              default: begin
                if (!dcmd_fire) state_q <= JOB_DCMD;
                else if (used_ptrs(start_job.size) > SEG_COUNT_W'(track_push)) state_q <= JOB_READS;
              end
            endcase
          end
        end
        JOB_READS: begin
          if (track_push && issued_q + 1'b1 == total) state_q <= JOB_IDLE;
        end
        JOB_WREQ: begin
          if (wbuf_req_ready && wreq_beat_q) state_q <= JOB_WDATA;
        end
        JOB_WDATA: begin
          if (track_push && wdata_count_q) state_q <= JOB_IDLE;
        end
        JOB_DCMD: begin
          if (dcmd_ready) state_q <= (used_ptrs(job_q.size) == '0) ? JOB_IDLE : JOB_READS;
        end
        default: state_q <= JOB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == JOB_IDLE && start_valid) begin
      job_q <= start_job;
      issued_q <= SEG_COUNT_W'(track_push);
      wreq_beat_q <= 1'b0;
      wdata_count_q <= 1'b0;
    end
    if (state_q == JOB_READS && track_push) issued_q <= issued_q + 1'b1;
    if (state_q == JOB_WREQ && wbuf_req_ready) wreq_beat_q <= 1'b1;
    if (state_q == JOB_WDATA && track_push) wdata_count_q <= 1'b1;
    if (dcmd_fire) job_seq_q <= push_seq_q;
  end

  zf_tag_pipe_fifo #(
      .T    (zf_tp_track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (track_push),
      .push_data(track_in),
      .pop_valid(track_valid),
      .pop_ready(track_pop),
      .pop_data (track_head),
      .space    (track_space)
  );

  // Remember each decompressor job until its last beat leaves
  assign djob_push = dcmd_fire;
  assign djob_pop = dout_valid && dout_ready && dout_last;

  zf_tag_pipe_fifo #(
      .T    (zf_tp_job_t),
      .DEPTH(DJOB_DEPTH)
  ) u_djob (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (djob_push),
      .push_data(dcmd_job),
      .pop_valid(djob_valid),
      .pop_ready(djob_pop),
      .pop_data (djob_head),
      .space    (djob_space)
  );

  // A damaged segment marks the job that read it, which can be younger than the job whose beats
  // leave the decompressor. Every segment of a job arrives before its first beat leaves, so
  // every beat of a damaged job is flagged.
  assign seg_damaged = seg_valid && seg_ready && rsp.uncorrectable != '0;
  assign beat_error = dout_error || damaged_q[pop_seq_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_seq_q <= '0;
      pop_seq_q <= '0;
      damaged_q <= '0;
      drop_pending_q <= 1'b0;
    end else begin
      if (djob_push) begin
        push_seq_q <= push_seq_q + 1'b1;
        damaged_q[push_seq_q] <= 1'b0;
      end
      if (seg_damaged) damaged_q[track_head.seq] <= 1'b1;
      if (djob_pop) pop_seq_q <= pop_seq_q + 1'b1;
      if (drop_valid && drop_ready) drop_pending_q <= 1'b0;
      if (djob_pop && beat_error) drop_pending_q <= 1'b1;
    end
  end

  // Keep the pointer of the first damaged segment of each job for the error log
  always_ff @(posedge clk) begin
    if (seg_damaged && !damaged_q[track_head.seq]) damaged_ptr_q[track_head.seq] <= track_head.ptr;
  end

  // Drop the block by its tag ID: invalidated, segments released, no write-back. The drop
  // names the segment to log in its install pointers, which a drop does not use otherwise, and
  // a format error names the block's first segment.
  always_ff @(posedge clk) begin
    if (djob_pop && beat_error) begin
      drop_op_q <= '0;
      drop_op_q.kind <= OPK_DROP;
      drop_op_q.set <= block_set(djob_head.block);
      drop_op_q.tag <= block_tag(djob_head.block);
      drop_op_q.tag_id <= djob_head.tag_id;
      drop_op_q.size <= djob_head.size;
      drop_op_q.id_ptrs <= djob_head.ptrs;
      drop_op_q.data_error <= 1'b1;
      drop_op_q.ptrs[0] <= damaged_q[pop_seq_q] ? damaged_ptr_q[pop_seq_q] : djob_head.ptrs[0];
    end
  end

  assign drop_valid = drop_pending_q;
  assign drop_op = drop_op_q;

  // A second damaged block waits at its last beat until the first drop is taken
  assign out_hold = dout_valid && dout_last && drop_pending_q && !drop_ready;

  // Route the responses in command order
  assign raw_beat  = rsp_valid && track_head.route == ROUTE_RBUF;
  assign seg_valid = rsp_valid && track_head.route == ROUTE_DECOMP;

  always_comb begin
    unique case (track_head.route)
      ROUTE_RBUF: rsp_ready = hit_data_ready && !dec_hit_valid;
      ROUTE_DECOMP: rsp_ready = seg_ready;
      ROUTE_DROP: rsp_ready = 1'b1;
      default: rsp_ready = !wack_damaged || write_err_ready;
    endcase
  end

  assign track_pop = rsp_valid && rsp_ready;

  // A write holds its block from its first command to its last response. Every
  // write in flight holds two track entries but the newest, so WRITE_DEPTH is
  // enough.
  assign wblock_push = state_q == JOB_WDATA && track_push && !wdata_count_q;

  zf_tag_pipe_fifo #(
      .T    (zf_block_addr_t),
      .DEPTH(WRITE_DEPTH)
  ) u_wblock (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (wblock_push),
      .push_data(job_q.block),
      .pop_valid(wblock_valid),
      .pop_ready(write_done),
      .pop_data (wblock_head),
      .space    (wblock_space)
  );

  // Report a word that stays damaged with its block and segment pointer. The
  // response waits while the report cannot be taken.
  assign wack_damaged = rsp_valid && track_head.route == ROUTE_WACK && rsp.uncorrectable != '0;
  assign write_err_valid = wack_damaged;

  always_comb begin
    write_err = '0;
    write_err.kind = ERR_DATA_UNCORRECTABLE;
    write_err.source = UNIT_TAG_PIPE;
    write_err.detail = ERR_DETAIL_W'(track_head.ptr);
    write_err.addr = block_base(wblock_head);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_error_q <= 1'b0;
    end else if (track_pop && track_head.route == ROUTE_WACK) begin
      write_error_q <= track_head.last ? 1'b0 : (rsp.uncorrectable != '0);
    end
  end

  assign write_done = track_pop && track_head.route == ROUTE_WACK && track_head.last;
  assign write_done_req = track_head.req;
  assign write_done_error = write_error_q || rsp.uncorrectable != '0;

  // A size-0 block reads nothing, so its slot ends with the decompressor command. That can
  // happen in the cycle in which the last response of an earlier job ends another slot.
  always_comb begin
    slot_done = '0;
    if (track_pop && track_head.last) slot_done[track_head.hit_slot] = 1'b1;
    if (dcmd_fire && used_ptrs(dcmd_job.size) == '0) slot_done[dcmd_job.hit_slot] = 1'b1;
  end

  zf_decompressor #(
      .TAG_W(DTAG_W)
  ) u_decompressor (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (dcmd_valid),
      .cmd_ready (dcmd_ready),
      .cmd_size  (dcmd_job.size),
      .cmd_sector(dcmd_job.sector),
      .cmd_tag   (dcmd_tag),
      .seg_valid (seg_valid),
      .seg_ready (seg_ready),
      .seg_data  (rsp.data),
      .out_valid (dout_valid),
      .out_ready (dout_ready),
      .out_data  (dout_data),
      .out_index (dout_index),
      .out_last  (dout_last),
      .out_error (dout_error),
      .out_tag   (dout_tag_bits)
  );

  assign dout_tag = dout_tag_bits;

  // The first two beats of a block are the requested sector
  assign dout_rbuf = dout_tag.to_rbuf && !dout_count_q[1];

  // Answers to store-back opens arrive while the block is read, and are used from its first beat
  zf_tag_pipe_fifo #(
      .T    (zf_tp_answer_t),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (answer_push),
      .push_data(answer),
      .pop_valid(answer_valid),
      .pop_ready(answer_pop),
      .pop_data (answer_head),
      .space    (answer_space)
  );

  assign answer_wait = dout_tag.answer && !answer_valid;
  assign answer_pop = djob_pop && dout_tag.answer;
  assign dout_fill = dout_tag.to_fill || (dout_tag.answer && answer_head.accepted);
  assign dout_mshr = dout_tag.answer ? answer_head.mshr : dout_tag.mshr;

  // A beat shown on either channel stays shown with the same payload until that
  // channel takes it, and leaves the decompressor once both channels have it.
  // A raw beat goes first only while no decompressed beat is shown.
  assign beat_started = hit_done_q || block_done_q || hit_shown_q || block_shown_q;
  assign beat_open = dout_valid && !answer_wait && (beat_started || !out_hold);
  assign shown_error = beat_started ? error_q : beat_error;

  assign dec_hit_valid = beat_open && dout_rbuf && !hit_done_q && (hit_shown_q || !raw_beat);
  assign block_data_valid = beat_open && dout_fill && !block_done_q;

  assign hit_side_done = !dout_rbuf || hit_done_q || (dec_hit_valid && hit_data_ready);
  assign block_side_done = !dout_fill || block_done_q || (block_data_valid && block_data_ready);
  assign dout_ready = beat_open && hit_side_done && block_side_done;

  always_ff @(posedge clk) begin
    if (!rst_n || (dout_valid && dout_ready)) begin
      hit_done_q    <= 1'b0;
      block_done_q  <= 1'b0;
      hit_shown_q   <= 1'b0;
      block_shown_q <= 1'b0;
    end else begin
      if (dec_hit_valid && hit_data_ready) hit_done_q <= 1'b1;
      if (block_data_valid && block_data_ready) block_done_q <= 1'b1;
      hit_shown_q   <= hit_shown_q || (dec_hit_valid && !hit_data_ready);
      block_shown_q <= block_shown_q || (block_data_valid && !block_data_ready);
    end
  end

  // Hold the error flag of a beat once it is shown
  always_ff @(posedge clk) begin
    if (beat_open && !beat_started) error_q <= beat_error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) dout_count_q <= '0;
    else if (dout_valid && dout_ready) dout_count_q <= dout_last ? 2'd0 : dout_count_q + 2'd1;
  end

  always_comb begin
    hit_data_valid = 1'b0;
    hit_data = '0;
    if (dec_hit_valid) begin
      hit_data_valid = 1'b1;
      hit_data.req   = dout_tag.req;
      hit_data.beat  = SECTOR_SEG_W'(dout_index[0]);
      hit_data.data  = dout_data;
      hit_data.error = shown_error;
    end else if (raw_beat) begin
      hit_data_valid = 1'b1;
      hit_data.req   = track_head.req;
      hit_data.beat  = SECTOR_SEG_W'(track_head.beat);
      hit_data.data  = rsp.data;
      hit_data.error = rsp.uncorrectable != '0;
      hit_data.damaged = rsp.uncorrectable != '0;
      hit_data.ptr = track_head.ptr;
    end
  end

  assign block_data.mshr = dout_mshr;
  assign block_data.seg = dout_index;
  assign block_data.data = dout_data;
  assign block_data.error = shown_error;

  // Response kind and corrected flags are not needed on this port
  logic unused;
  assign unused = ^{rsp.write, rsp.corrected, rsp.id, wbuf_data.req, wbuf_data.beat, djob_head,
                   answer_space, wblock_valid, wblock_space};

endmodule
