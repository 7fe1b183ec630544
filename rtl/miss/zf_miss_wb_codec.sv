// Miss engine write-back codec

module zf_miss_wb_codec
  import zf_pkg::*;
#(
    localparam int unsigned WB_ADDR_W = WB_SLOT_W + SEG_IDX_W,
    localparam int unsigned CODECS = (VARIANT == VARIANT_U) ? 2 : 1,
    localparam int unsigned LANE_W = (CODECS > 1) ? $clog2(CODECS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Port D responses
    input  logic                 rsp_valid,
    input  zf_seg_data_t         rsp_data,
    input  zf_wb_slot_t          rsp_slot,
    input  zf_seg_idx_t          rsp_seg,
    input  logic                 rsp_last,
    input  logic                 rsp_raw,
    input  zf_size_t             rsp_size,
    input  logic    [LANE_W-1:0] rsp_lane,
    output logic                 rsp_codec_ready,
    output logic                 rsp_to_buffer,

    // Slot buffer and image buffer writes
    output logic                 buf_wr_en,
    output logic [WB_ADDR_W-1:0] buf_wr_addr,
    output zf_seg_data_t         buf_wr_data,
    output logic                 image_wr_en,
    output logic [WB_ADDR_W-1:0] image_wr_addr,
    output zf_seg_data_t         image_wr_data,

    // Finished blocks, one per codec
    output logic        [CODECS-1:0] done_valid,
    output zf_wb_slot_t [CODECS-1:0] done_slot,
    output logic        [CODECS-1:0] done_damaged,
    output logic        [CODECS-1:0] done_resize,
    output zf_size_t    [CODECS-1:0] done_size,
    output logic                     busy
);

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
        .cmd_size  (rsp_size),
        .cmd_sector(1'b0),
        .cmd_tag   (rsp_slot),
        .seg_valid (dec_seg_valid),
        .seg_ready (dec_seg_ready),
        .seg_data  (rsp_data),
        .out_valid (dec_out_valid),
        .out_ready (1'b1),
        .out_data  (dec_out_data),
        .out_index (dec_out_index),
        .out_last  (dec_out_last),
        .out_error (dec_out_error),
        .out_tag   (dec_out_tag)
    );

    // Decompressed segments go to the slot buffer, which holds no image
    assign buf_wr_en        = dec_out_valid;
    assign buf_wr_addr      = {dec_out_tag, dec_out_index};
    assign buf_wr_data      = dec_out_data;
    assign image_wr_en      = 1'b0;
    assign image_wr_addr    = '0;
    assign image_wr_data    = '0;
    assign done_valid[0]    = dec_out_valid && dec_out_last;
    assign done_slot[0]     = dec_out_tag;
    assign done_damaged[0]  = dec_out_error;
    assign done_resize[0]   = 1'b0;
    assign done_size[0]     = SIZE_RAW;
    assign busy             = cmd_sent_q || dec_out_valid;

    // The lane and the raw copy's segment index are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{rsp_lane, rsp_seg};
  end else begin : g_compress
    localparam int unsigned JOBS_W = 3;

    // Lane inputs
    logic        [CODECS-1:0]                    lane_rsp;
    logic        [CODECS-1:0]                    lane_take;
    logic        [CODECS-1:0]                    hold_valid_q;
    logic        [CODECS-1:0][ CODEC_BEAT_W-1:0] hold_data_q;
    logic        [CODECS-1:0][ CODEC_BEAT_W-1:0] comp_in_data;
    logic        [CODECS-1:0]                    comp_in_valid;
    logic        [CODECS-1:0]                    comp_in_ready;
    logic        [CODECS-1:0][       JOBS_W-1:0] jobs_q;
    logic        [CODECS-1:0]                    codec_clk;

    // Results and the image writer
    logic        [CODECS-1:0]                    comp_out_valid;
    logic        [CODECS-1:0]                    comp_out_ready;
    zf_size_t    [CODECS-1:0]                    comp_out_size;
    logic        [CODECS-1:0][CODEC_IMAGE_W-1:0] comp_out_image;
    zf_wb_slot_t [CODECS-1:0]                    comp_out_tag;
    logic        [CODECS-1:0]                    image_pending;
    logic                                        image_pick;
    logic                                        image_owner_q;
    zf_seg_idx_t                                 image_seg_q;
    logic                                        image_last;

    // Raw blocks of each read lane feed that lane's compressor, the low half
    // of a segment at once and the high half from the hold register in the
    // next cycle. Each lane reads at most every other cycle, so the two
    // compressors together take one segment per cycle.
    for (genvar lane = 0; lane < CODECS; lane++) begin : g_lane
      assign lane_rsp[lane] = rsp_valid && rsp_raw && (rsp_lane == LANE_W'(lane));
      assign comp_in_valid[lane] = hold_valid_q[lane] || lane_rsp[lane];
      assign comp_in_data[lane] = hold_valid_q[lane] ? hold_data_q[lane] :
          rsp_data[CODEC_BEAT_W-1:0];
      assign lane_take[lane] = lane_rsp[lane] && !hold_valid_q[lane] && comp_in_ready[lane];

      // Run the compressor's clock only while it holds a block or a response
      // waits. The enable uses registers only, so that it does not depend on
      // the slot state of the response.
      zf_clock_gate u_codec_gate (
          .clk_i        (clk),
          .enable_i     (!rst_n || rsp_valid || hold_valid_q[lane] || (jobs_q[lane] != '0)),
          .test_enable_i(1'b0),
          .clk_o        (codec_clk[lane])
      );

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          hold_valid_q[lane] <= 1'b0;
          jobs_q[lane] <= '0;
        end else begin
          if (lane_take[lane]) begin
            hold_valid_q[lane] <= 1'b1;
          end else if (comp_in_ready[lane]) begin
            hold_valid_q[lane] <= 1'b0;
          end
          jobs_q[lane] <= jobs_q[lane] + JOBS_W'(lane_take[lane] && rsp_seg == '0)
              - JOBS_W'(comp_out_valid[lane] && comp_out_ready[lane]);
        end
      end

      always_ff @(posedge codec_clk[lane]) begin
        if (lane_take[lane]) hold_data_q[lane] <= rsp_data[SEG_W-1:CODEC_BEAT_W];
      end

      zf_compressor #(
          .TAG_W(WB_SLOT_W)
      ) u_wb_compressor (
          .clk      (codec_clk[lane]),
          .rst_n    (rst_n),
          .in_valid (comp_in_valid[lane]),
          .in_ready (comp_in_ready[lane]),
          .in_data  (comp_in_data[lane]),
          .in_tag   (rsp_slot),
          .out_valid(comp_out_valid[lane]),
          .out_ready(comp_out_ready[lane]),
          .out_size (comp_out_size[lane]),
          .out_image(comp_out_image[lane]),
          .out_tag  (comp_out_tag[lane])
      );

      assign image_pending[lane] = comp_out_valid[lane] && (comp_out_size[lane] != '0) &&
          (comp_out_size[lane] != SIZE_RAW);
      assign comp_out_ready[lane] = !image_pending[lane] ||
          ((image_pick == 1'(lane)) && image_last);
      assign done_valid[lane] = comp_out_valid[lane] && comp_out_ready[lane];
      assign done_slot[lane] = comp_out_tag[lane];
      assign done_damaged[lane] = 1'b0;
      assign done_resize[lane] = 1'b1;
      assign done_size[lane] = comp_out_size[lane];
    end

    // Raw segments are copied to the slot buffer as the compressor takes
    // them, and compressed sources go there directly
    assign rsp_codec_ready = |lane_take;
    assign rsp_to_buffer = !rsp_raw;
    assign buf_wr_en = 1'b0;
    assign buf_wr_addr = '0;
    assign buf_wr_data = '0;

    // Write one image segment per cycle, a started image to its end and
    // otherwise the compressor that did not write last
    assign image_pick = (image_seg_q != '0) ? image_owner_q :
        (image_pending[1] && (!image_pending[0] || !image_owner_q));
    assign image_last = SIZE_W'(image_seg_q) + 1'b1 == comp_out_size[image_pick];
    assign image_wr_en = image_pending[image_pick];
    assign image_wr_addr = {comp_out_tag[image_pick], image_seg_q};

    // Select the image segment without indexing past the third
    always_comb begin
      image_wr_data = '0;
      for (int unsigned segment = 0; segment < IMAGE_SEGS; segment++) begin
        if (image_seg_q == SEG_IDX_W'(segment)) begin
          image_wr_data = comp_out_image[image_pick][segment*SEG_W+:SEG_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        image_seg_q   <= '0;
        image_owner_q <= 1'b0;
      end else if (image_wr_en) begin
        image_seg_q   <= image_last ? '0 : image_seg_q + 1'b1;
        image_owner_q <= image_pick;
      end
    end

    assign busy = (|hold_valid_q) || (|jobs_q);

    // The decompressor's size input has no use here
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{rsp_size, rsp_last};
  end

endmodule
