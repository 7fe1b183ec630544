// Recompression data port and compressor feed

module zf_recomp_feed
  import zf_pkg::*;
#(
    localparam int unsigned BUFFER_SEGS = 4,
    localparam int unsigned BUFFER_W    = $clog2(BUFFER_SEGS),
    localparam int unsigned CREDIT_W    = $clog2(BUFFER_SEGS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Raw block to read
    input  logic            read_valid,
    input  zf_recomp_slot_t read_job,
    input  zf_seg_ptrs_t    read_ptrs,
    output logic            read_taken,
    output logic            read_skipped,
    input  logic            read_cancel,

    // Image segment to write
    input  logic            write_valid,
    input  zf_recomp_slot_t write_job,
    input  zf_seg_idx_t     write_seg,
    input  zf_seg_ptr_t     write_ptr,
    input  zf_seg_data_t    write_data,
    output logic            write_fire,

    // Answers
    output logic            write_done,
    output zf_recomp_slot_t write_done_job,
    output logic            damage_valid,
    output zf_recomp_slot_t damage_job,
    output zf_seg_idx_t     damage_seg,

    zf_data_port_if.client data,

    // Compressor input
    output logic                             comp_in_valid,
    input  logic                             comp_in_ready,
    output logic          [CODEC_BEAT_W-1:0] comp_in_data,
    output zf_codec_job_t                    comp_in_job,

    output logic idle
);

  typedef struct packed {
    zf_recomp_slot_t job;
    zf_seg_idx_t     seg;
  } read_id_t;

  // Read issue
  zf_seg_idx_t                       read_seg_q;
  logic            [   CREDIT_W-1:0] credits_used_q;
  logic                              read_want;
  logic                              read_fire;
  logic                              read_skip;

  // Command owner while a command waits
  logic                              owner_held_q;
  logic                              owner_write_q;
  logic                              pick_write;
  logic                              cmd_fire;

  // Segment buffer towards the compressor
  zf_seg_data_t    [BUFFER_SEGS-1:0] buffer_data_q;
  zf_recomp_slot_t [BUFFER_SEGS-1:0] buffer_job_q;
  logic            [   BUFFER_W-1:0] buffer_head_q;
  logic            [   BUFFER_W-1:0] buffer_tail_q;
  logic            [   CREDIT_W-1:0] buffer_count_q;
  logic                              half_q;
  logic                              beat_fire;
  logic                              seg_taken;
  logic                              rsp_fire;
  logic                              read_rsp;
  read_id_t                          rsp_id;
  logic                              buffer_clk;

  // Pass over a job whose reads have not begun while the slice pauses. A read that waits
  // for the port stays, because a command may not be withdrawn.
  assign read_skip = read_valid && read_cancel && read_seg_q == '0 &&
      !(owner_held_q && !owner_write_q);

  // Issue a read only with room in the buffer, so read answers never wait
  assign read_want  = read_valid && !read_skip && credits_used_q < CREDIT_W'(BUFFER_SEGS);

  // Give raw reads the port first, and keep the owner of a waiting command
  assign pick_write = owner_held_q ? owner_write_q : write_valid && !read_want;
  assign cmd_fire   = data.cmd_valid && data.cmd_ready;
  assign read_fire  = cmd_fire && !pick_write;
  assign write_fire = cmd_fire && pick_write;
  assign read_taken = read_skip || read_fire && read_seg_q == SEG_IDX_W'(SEGS_PER_BLOCK - 1);
  assign read_skipped = read_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_held_q  <= 1'b0;
      owner_write_q <= 1'b0;
    end else begin
      owner_held_q  <= data.cmd_valid && !data.cmd_ready;
      owner_write_q <= pick_write;
    end
  end

  always_comb begin
    data.cmd = '0;
    if (pick_write) begin
      data.cmd_valid = write_valid;
      data.cmd.write = 1'b1;
      data.cmd.id = DATA_ID_W'({write_job, write_seg});
      data.cmd.ptr = write_ptr;
      data.cmd.mask = '1;
      data.cmd.data = write_data;
    end else begin
      data.cmd_valid = read_want;
      data.cmd.id = DATA_ID_W'({read_job, read_seg_q});
      data.cmd.ptr = read_ptrs[read_seg_q];
    end
  end

  // Count read segments and buffer credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seg_q <= '0;
      credits_used_q <= '0;
    end else begin
      if (read_fire) read_seg_q <= read_seg_q + 1'b1;
      credits_used_q <= credits_used_q + CREDIT_W'(read_fire) - CREDIT_W'(seg_taken);
    end
  end

  // Route answers, reads into the buffer and writes back to their job
  assign data.rsp_ready = 1'b1;
  assign rsp_fire = data.rsp_valid && data.rsp_ready;
  assign read_rsp = rsp_fire && !data.rsp.write;
  assign rsp_id = read_id_t'(data.rsp.id[$bits(read_id_t)-1:0]);

  assign write_done = rsp_fire && data.rsp.write;
  assign write_done_job = rsp_id.job;
  assign damage_valid = read_rsp && data.rsp.uncorrectable != '0;
  assign damage_job = rsp_id.job;
  assign damage_seg = rsp_id.seg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_head_q <= '0;
      buffer_tail_q <= '0;
      buffer_count_q <= '0;
      half_q <= 1'b0;
    end else begin
      if (read_rsp) buffer_tail_q <= buffer_tail_q + 1'b1;
      if (seg_taken) buffer_head_q <= buffer_head_q + 1'b1;
      buffer_count_q <= buffer_count_q + CREDIT_W'(read_rsp) - CREDIT_W'(seg_taken);
      if (beat_fire) half_q <= !half_q;
    end
  end

  // Gate the segment buffer, which loads only with a read answer
  zf_clock_gate u_buffer_gate (
      .clk_i        (clk),
      .enable_i     (read_rsp),
      .test_enable_i(1'b0),
      .clk_o        (buffer_clk)
  );

  always_ff @(posedge buffer_clk) begin
    if (read_rsp) begin
      buffer_data_q[buffer_tail_q] <= data.rsp.data;
      buffer_job_q[buffer_tail_q]  <= rsp_id.job;
    end
  end

  // Feed the compressor two beats per segment
  assign beat_fire = comp_in_valid && comp_in_ready;
  assign seg_taken = beat_fire && half_q;
  assign comp_in_valid = buffer_count_q != '0;
  assign comp_in_data = buffer_data_q[buffer_head_q][half_q*CODEC_BEAT_W+:CODEC_BEAT_W];
  assign comp_in_job = CODEC_JOB_W'(buffer_job_q[buffer_head_q]);

  assign idle = credits_used_q == '0 && !owner_held_q;

endmodule
