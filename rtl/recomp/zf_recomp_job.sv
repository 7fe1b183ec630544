// Recompression job sequencer

module zf_recomp_job
  import zf_pkg::*;
#(
    localparam int unsigned BEATS        = BLOCK_BYTES * 8 / CODEC_BEAT_W,
    localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Queue head and control
    input  logic            comp_enable,
    input  logic            hold,
    input  logic            queue_empty,
    input  zf_tag_id_t      queue_tag_id,
    input  zf_recomp_slot_t queue_slot,
    output logic            pop,
    output logic            idle,

    zf_recomp_if.recomp    recomp,
    zf_data_port_if.client data,
    zf_alloc_if.client     alloc,

    // Compressor
    output logic                              comp_in_valid,
    input  logic                              comp_in_ready,
    output logic          [ CODEC_BEAT_W-1:0] comp_in_data,
    output zf_codec_job_t                     comp_in_job,
    input  logic                              comp_out_valid,
    output logic                              comp_out_ready,
    input  zf_size_t                          comp_out_size,
    input  logic          [CODEC_IMAGE_W-1:0] comp_out_image,

    // Events
    output logic           started,
    output logic           skipped,
    output logic           committed,
    output logic           aborted,
    output logic           damaged,
    output zf_block_addr_t damaged_block,
    output zf_seg_ptr_t    damaged_ptr,
    input  logic           damage_busy
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_START_RESP,
    S_READ,
    S_RESULT,
    S_RESERVE,
    S_GRANT,
    S_WRITE,
    S_COMMIT,
    S_COMMIT_RESP
  } state_e;

  localparam logic [SEG_COUNT_W-1:0] ALL_SEGS = SEG_COUNT_W'(SEGS_PER_BLOCK);
  localparam logic [BEAT_COUNT_W-1:0] ALL_BEATS = BEAT_COUNT_W'(BEATS);

  state_e                               state_q;

  // Job record
  zf_recomp_slot_t                      slot_q;
  zf_tag_id_t                           tag_id_q;
  zf_block_addr_t                       block_q;
  zf_seg_ptrs_t                         old_ptrs_q;
  zf_seg_ptrs_t                         new_ptrs_q;
  zf_size_t                             size_q;
  logic                                 cancel_q;
  logic                                 damaged_q;
  zf_seg_ptr_t                          damaged_ptr_q;

  // Segment transfers
  logic            [   SEG_COUNT_W-1:0] cmd_count_q;
  logic            [   SEG_COUNT_W-1:0] rsp_count_q;
  logic            [   SEG_COUNT_W-1:0] cmd_limit;
  logic                                 cmd_fire;
  logic                                 rsp_fire;

  // Compressor feed, one segment split into two beats
  zf_seg_data_t                         seg_q;
  logic                                 seg_valid_q;
  logic                                 half_q;
  logic            [  BEAT_COUNT_W-1:0] beat_count_q;
  logic                                 beat_fire;
  logic                                 seg_taken;
  zf_seg_data_t    [SEGS_PER_BLOCK-1:0] image_segs;

  // Handshakes of this cycle
  logic                                 pop_fire;
  logic                                 start_fire;
  logic                                 start_resp_fire;
  logic                                 result_seen;
  logic                                 result_log;
  logic                                 reserve_fire;
  logic                                 grant_fire;
  logic                                 commit_fire;
  logic                                 commit_resp_fire;
  logic                                 writes_done;
  logic                                 wants_segs;

  // Pop only when running, and drop the entry at once while compression is off
  assign pop = state_q == S_IDLE && !queue_empty && !hold;
  assign pop_fire = pop;
  assign idle = state_q == S_IDLE;

  assign start_fire = recomp.start_valid && recomp.start_ready;
  assign start_resp_fire = recomp.start_resp_valid && recomp.start_resp_ready;
  assign reserve_fire = alloc.reserve_valid && alloc.reserve_ready;
  assign grant_fire = alloc.grant_valid && alloc.grant_ready;
  assign commit_fire = recomp.commit_valid && recomp.commit_ready;
  assign commit_resp_fire = recomp.commit_resp_valid && recomp.commit_resp_ready;
  assign cmd_fire = data.cmd_valid && data.cmd_ready;
  assign rsp_fire = data.rsp_valid && data.rsp_ready;
  assign beat_fire = comp_in_valid && comp_in_ready;
  assign seg_taken = beat_fire && half_q;

  // Wait with a damaged result while the previous report is still out
  assign result_seen = state_q == S_RESULT && comp_out_valid && !(damaged_q && damage_busy);
  assign result_log = result_seen && damaged_q;
  assign wants_segs = comp_out_size != '0 && comp_out_size != SIZE_RAW;
  assign writes_done = rsp_count_q == SEG_COUNT_W'(size_q);

  // Step the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else begin
      unique case (state_q)
        S_IDLE: if (pop_fire && comp_enable) state_q <= S_START;
        S_START: if (start_fire) state_q <= S_START_RESP;
        S_START_RESP: begin
          if (start_resp_fire) begin
            state_q <= (recomp.start_resp.status == START_ACCEPTED) ? S_READ : S_IDLE;
          end
        end
        S_READ: if (beat_count_q == ALL_BEATS) state_q <= S_RESULT;
        S_RESULT: begin
          if (result_seen) state_q <= (!damaged_q && wants_segs) ? S_RESERVE : S_COMMIT;
        end
        S_RESERVE: if (reserve_fire) state_q <= S_GRANT;
        S_GRANT: if (grant_fire) state_q <= alloc.grant.granted ? S_WRITE : S_COMMIT;
        S_WRITE: if (writes_done) state_q <= S_COMMIT;
        S_COMMIT: if (commit_fire) state_q <= S_COMMIT_RESP;
        S_COMMIT_RESP: if (commit_resp_fire) state_q <= S_IDLE;
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Record the job
  always_ff @(posedge clk) begin
    if (state_q == S_IDLE && pop_fire) begin
      slot_q   <= queue_slot;
      tag_id_q <= queue_tag_id;
    end
    if (state_q == S_START_RESP && start_resp_fire) begin
      block_q    <= recomp.start_resp.block;
      old_ptrs_q <= recomp.start_resp.ptrs;
      new_ptrs_q <= '0;
    end
    if (result_seen) size_q <= comp_out_size;
    if (state_q == S_GRANT && grant_fire && alloc.grant.granted) new_ptrs_q <= alloc.grant.ptrs;
    if (rsp_fire && state_q == S_READ && data.rsp.uncorrectable != '0 && !damaged_q) begin
      damaged_ptr_q <= old_ptrs_q[rsp_count_q[SEG_IDX_W-1:0]];
    end
  end

  // Track damage and give-up, both cleared by a new start
  always_ff @(posedge clk) begin
    if (!rst_n || start_resp_fire) begin
      damaged_q <= 1'b0;
      cancel_q  <= 1'b0;
    end else begin
      if (rsp_fire && state_q == S_READ && data.rsp.uncorrectable != '0) damaged_q <= 1'b1;
      if (result_log) cancel_q <= 1'b1;
      if (state_q == S_GRANT && grant_fire && !alloc.grant.granted) cancel_q <= 1'b1;
    end
  end

  // Count segment commands and responses of the read and write phases
  always_ff @(posedge clk) begin
    if (!rst_n || start_resp_fire || grant_fire) begin
      cmd_count_q <= '0;
      rsp_count_q <= '0;
    end else begin
      if (cmd_fire) cmd_count_q <= cmd_count_q + 1'b1;
      if (rsp_fire) rsp_count_q <= rsp_count_q + 1'b1;
    end
  end

  assign cmd_limit  = (state_q == S_READ) ? ALL_SEGS : SEG_COUNT_W'(size_q);

  // Split the image into segments, with a zero fourth one so that every index is in range
  assign image_segs = {{SEG_W{1'b0}}, comp_out_image};

  // Drive segment commands, reads of the raw block then writes of the image
  always_comb begin
    data.cmd_valid = (state_q == S_READ || state_q == S_WRITE) && cmd_count_q < cmd_limit;
    data.cmd = '0;
    data.cmd.write = state_q == S_WRITE;
    data.cmd.id = DATA_ID_W'({slot_q, cmd_count_q[SEG_IDX_W-1:0]});
    if (state_q == S_WRITE) begin
      data.cmd.ptr  = new_ptrs_q[cmd_count_q[SEG_IDX_W-1:0]];
      data.cmd.mask = '1;
      data.cmd.data = image_segs[cmd_count_q[SEG_IDX_W-1:0]];
    end else begin
      data.cmd.ptr = old_ptrs_q[cmd_count_q[SEG_IDX_W-1:0]];
    end
  end

  // Take read data while the feed buffer frees up, write answers at once
  assign data.rsp_ready = (state_q == S_READ) ? (!seg_valid_q || seg_taken) : (state_q == S_WRITE);

  // Feed the compressor two beats per segment
  always_ff @(posedge clk) begin
    if (!rst_n || start_resp_fire) begin
      seg_valid_q  <= 1'b0;
      half_q       <= 1'b0;
      beat_count_q <= '0;
    end else begin
      if (rsp_fire && state_q == S_READ) seg_valid_q <= 1'b1;
      else if (seg_taken) seg_valid_q <= 1'b0;
      if (beat_fire) begin
        half_q <= !half_q;
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_fire && state_q == S_READ) seg_q <= data.rsp.data;
  end

  assign comp_in_valid = seg_valid_q;
  assign comp_in_data = seg_q[half_q*CODEC_BEAT_W+:CODEC_BEAT_W];
  assign comp_in_job = CODEC_JOB_W'(slot_q);

  // Hold the result as write data until the commit goes out
  assign comp_out_ready = state_q == S_COMMIT;

  // Tag pipeline requests
  assign recomp.start_valid = state_q == S_START;
  assign recomp.start.slot = slot_q;
  assign recomp.start.tag_id = tag_id_q;
  assign recomp.start_resp_ready = state_q == S_START_RESP;

  assign recomp.commit_valid = state_q == S_COMMIT;
  assign recomp.commit.slot = slot_q;
  assign recomp.commit.tag_id = tag_id_q;
  assign recomp.commit.tag = block_tag(block_q);
  assign recomp.commit.cancel = cancel_q;
  assign recomp.commit.size = size_q;
  assign recomp.commit.ptrs = new_ptrs_q;
  assign recomp.commit.old_ptrs = old_ptrs_q;
  assign recomp.commit_resp_ready = state_q == S_COMMIT_RESP;

  // Segment reservation without waiting
  assign alloc.reserve_valid = state_q == S_RESERVE;
  assign alloc.reserve.count = SEG_COUNT_W'(size_q);
  assign alloc.reserve.hold = 1'b0;
  assign alloc.grant_ready = state_q == S_GRANT;

  // New segments go back through the tag pipeline's commit, never from here
  assign alloc.free_valid = 1'b0;
  assign alloc.free = '0;

  // Events
  assign started = start_resp_fire && recomp.start_resp.status == START_ACCEPTED;
  assign skipped = start_resp_fire && recomp.start_resp.status != START_ACCEPTED;
  assign committed = commit_resp_fire && !cancel_q && recomp.commit_resp.status == COMMIT_DONE;
  assign aborted = commit_resp_fire && (cancel_q || recomp.commit_resp.status != COMMIT_DONE);
  assign damaged = result_log;
  assign damaged_block = block_q;
  assign damaged_ptr = damaged_ptr_q;

endmodule
