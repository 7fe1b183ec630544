// Recompression result handling

module zf_recomp_result
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Compressor output
    input  logic                                comp_out_valid,
    output logic                                comp_out_ready,
    input  zf_size_t                            comp_out_size,
    input  logic            [CODEC_IMAGE_W-1:0] comp_out_image,
    input  zf_recomp_slot_t                     comp_out_job,

    // Job of the result
    output zf_recomp_slot_t result_job,
    input  logic            result_damaged,
    output logic            result_grant,
    output zf_seg_ptrs_t    result_ptrs,
    output logic            result_close,
    output zf_size_t        result_size,
    output logic            result_cancel,

    zf_alloc_if.client alloc,

    // Image segment to write
    output logic         write_valid,
    output zf_seg_idx_t  write_seg,
    output zf_seg_ptr_t  write_ptr,
    output zf_seg_data_t write_data,
    input  logic         write_fire,

    // Pause, which drops a result that would need segments
    input logic cancel,

    // Damage report
    output logic damaged,
    input  logic damage_busy,

    output logic idle
);

  typedef enum logic [1:0] {
    R_IDLE,
    R_GRANT,
    R_WRITE
  } result_state_e;

  result_state_e                        state_q;
  logic                                 held_q;
  zf_size_t                             size_q;
  logic            [ CODEC_IMAGE_W-1:0] image_q;
  zf_recomp_slot_t                      job_q;
  zf_seg_ptrs_t                         ptrs_q;
  zf_seg_idx_t                          seg_q;
  logic                                 wants_segs;
  logic                                 grant_fire;
  logic                                 last_write;
  zf_seg_data_t    [SEGS_PER_BLOCK-1:0] image_segs;
  logic                                 take;
  logic                                 image_clk;
  logic                                 write_clk;

  // Take every result off the compressor at once, so its next block never waits on the
  // reservation and the image writes of this one
  assign comp_out_ready = !held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= 1'b0;
    else if (comp_out_valid && !held_q) held_q <= 1'b1;
    else if (result_close) held_q <= 1'b0;
  end

  assign take = comp_out_valid && !held_q;

  // Gate the result, which loads only when it is taken
  zf_clock_gate u_image_gate (
      .clk_i        (clk),
      .enable_i     (take),
      .test_enable_i(1'b0),
      .clk_o        (image_clk)
  );

  always_ff @(posedge image_clk) begin
    if (take) begin
      size_q  <= comp_out_size;
      image_q <= comp_out_image;
      job_q   <= comp_out_job;
    end
  end

  assign result_job = job_q;
  assign wants_segs = size_q != '0 && size_q != SIZE_RAW;
  assign grant_fire = alloc.grant_valid && alloc.grant_ready;
  assign last_write = write_fire && seg_q == SEG_IDX_W'(size_q - 1'b1);

  // Wait with a damaged result while the previous report is still out
  assign damaged = state_q == R_IDLE && held_q && result_damaged && !damage_busy;

  // Step through reservation and image writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
    end else begin
      unique case (state_q)
        R_IDLE:  if (alloc.reserve_valid && alloc.reserve_ready) state_q <= R_GRANT;
        R_GRANT: if (grant_fire) state_q <= alloc.grant.granted ? R_WRITE : R_IDLE;
        R_WRITE: if (last_write) state_q <= R_IDLE;
        default: state_q <= R_IDLE;
      endcase
    end
  end

  // Gate the pointers and write position, which move only on a grant or a write. The gate
  // opens in the states that take them, so its enable comes from registers and not from the
  // late grant and write handshakes.
  zf_clock_gate u_write_gate (
      .clk_i        (clk),
      .enable_i     (state_q == R_GRANT || state_q == R_WRITE),
      .test_enable_i(1'b0),
      .clk_o        (write_clk)
  );

  always_ff @(posedge write_clk) begin
    if (grant_fire) ptrs_q <= alloc.grant.ptrs;
    if (grant_fire) seg_q <= '0;
    else if (write_fire) seg_q <= seg_q + 1'b1;
  end

  // Reserve segments at once for a compressed image, and never wait for them.
  // A pause cancels only a request not yet offered, because an offered request
  // must stay until the allocator takes it.
  logic offered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) offered_q <= 1'b0;
    else offered_q <= alloc.reserve_valid && !alloc.reserve_ready;
  end

  assign alloc.reserve_valid = state_q == R_IDLE && held_q && !result_damaged && wants_segs &&
      (!cancel || offered_q);
  assign alloc.reserve.count = SEG_COUNT_W'(size_q);
  assign alloc.reserve.hold = 1'b0;
  assign alloc.grant_ready = state_q == R_GRANT;

  // New segments go back through the tag pipeline's commit, never from here
  assign alloc.free_valid = 1'b0;
  assign alloc.free = '0;

  // Split the image into segments, with a zero fourth one so that every index is in range
  assign image_segs = {{SEG_W{1'b0}}, image_q};

  assign write_valid = state_q == R_WRITE;
  assign write_seg = seg_q;
  assign write_ptr = ptrs_q[seg_q];
  assign write_data = image_segs[seg_q];

  // Close the result once its image is out, or at once when no image is written
  assign result_grant = grant_fire && alloc.grant.granted;
  assign result_ptrs = alloc.grant.ptrs;
  assign result_size = size_q;
  always_comb begin
    result_close  = 1'b0;
    result_cancel = 1'b0;
    unique case (state_q)
      R_IDLE: begin
        if (held_q && result_damaged) begin
          result_close  = !damage_busy;
          result_cancel = 1'b1;
        end else if (held_q && !wants_segs) begin
          result_close = 1'b1;
        end else if (held_q && cancel && !offered_q) begin
          result_close  = 1'b1;
          result_cancel = 1'b1;
        end
      end
      R_GRANT: begin
        result_close  = grant_fire && !alloc.grant.granted;
        result_cancel = 1'b1;
      end
      R_WRITE: result_close = last_write;
      default: ;
    endcase
  end

  assign idle = state_q == R_IDLE && !held_q;

endmodule
