// Codec round-trip harness

module zf_codec_roundtrip_harness #(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned CYCLE_LIMIT = 40,
    parameter int unsigned RESULT_LIMIT = 15
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [   1023:0] block_i,
    input  logic             sector_i,
    input  logic [TAG_W-1:0] tag_i,
    output logic             done_o,
    output logic [     15:0] blocks_o
);

  localparam int unsigned BlockW = 1024;
  localparam int unsigned BeatW = 128;
  localparam int unsigned SegW = 256;
  localparam int unsigned Beats = BlockW / BeatW;
  localparam int unsigned ImageW = 768;
  localparam logic [2:0] SizeRaw = 3'd4;

  typedef enum logic [2:0] {
    StIdle,
    StFeed,
    StResult,
    StCommand,
    StSegments,
    StCollect,
    StDone
  } state_e;

  state_e state_q;
  logic [BlockW-1:0] block_q;
  logic sector_q;
  logic [TAG_W-1:0] tag_q;
  logic [2:0] beat_q;
  logic [2:0] size_q;
  logic [ImageW-1:0] image_q;
  logic [2:0] segment_q;
  logic [2:0] out_count_q;

  // Compressor
  logic comp_in_valid;
  logic comp_in_ready;
  logic [BeatW-1:0] comp_in_data;
  logic comp_out_valid;
  logic comp_out_ready;
  logic [2:0] comp_out_size;
  logic [ImageW-1:0] comp_out_image;
  logic [TAG_W-1:0] comp_out_tag;

  assign comp_in_valid  = state_q == StFeed;
  assign comp_in_data   = block_q[BeatW*beat_q+:BeatW];
  assign comp_out_ready = state_q == StResult;

  zf_compressor #(
      .TAG_W(TAG_W)
  ) u_compressor (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(comp_in_valid),
      .in_ready(comp_in_ready),
      .in_data(comp_in_data),
      .in_tag(tag_q),
      .out_valid(comp_out_valid),
      .out_ready(comp_out_ready),
      .out_size(comp_out_size),
      .out_image(comp_out_image),
      .out_tag(comp_out_tag)
  );

  // Decompressor
  logic dec_cmd_valid;
  logic dec_cmd_ready;
  logic dec_seg_valid;
  logic dec_seg_ready;
  logic [SegW-1:0] dec_seg_data;
  logic dec_out_valid;
  logic dec_out_ready;
  logic [SegW-1:0] dec_out_data;
  logic [1:0] dec_out_index;
  logic dec_out_last;
  logic dec_out_error;
  logic [TAG_W-1:0] dec_out_tag;

  assign dec_cmd_valid = state_q == StCommand;
  assign dec_seg_valid = state_q == StSegments;
  assign dec_out_ready = state_q == StCollect;

  // Send the raw block itself for size 4
  always_comb begin
    if (size_q == SizeRaw) begin
      dec_seg_data = block_q[SegW*segment_q+:SegW];
    end else begin
      dec_seg_data = segment_q < 3'd3 ? image_q[SegW*segment_q+:SegW] : '0;
    end
  end

  zf_decompressor #(
      .TAG_W(TAG_W)
  ) u_decompressor (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(dec_cmd_valid),
      .cmd_ready(dec_cmd_ready),
      .cmd_size(size_q),
      .cmd_sector(sector_q),
      .cmd_tag(tag_q),
      .seg_valid(dec_seg_valid),
      .seg_ready(dec_seg_ready),
      .seg_data(dec_seg_data),
      .out_valid(dec_out_valid),
      .out_ready(dec_out_ready),
      .out_data(dec_out_data),
      .out_index(dec_out_index),
      .out_last(dec_out_last),
      .out_error(dec_out_error),
      .out_tag(dec_out_tag)
  );

  // Sequence one block at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
      beat_q <= '0;
      segment_q <= '0;
      out_count_q <= '0;
      blocks_o <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          state_q <= StFeed;
          beat_q  <= '0;
        end
        StFeed: begin
          if (comp_in_ready) begin
            beat_q <= beat_q + 3'd1;
            if (beat_q == 3'(Beats - 1)) state_q <= StResult;
          end
        end
        StResult: begin
          if (comp_out_valid) state_q <= StCommand;
        end
        StCommand: begin
          if (dec_cmd_ready) begin
            segment_q <= '0;
            out_count_q <= '0;
            state_q <= size_q == 3'd0 ? StCollect : StSegments;
          end
        end
        StSegments: begin
          if (dec_seg_ready) begin
            segment_q <= segment_q + 3'd1;
            if (segment_q + 3'd1 == size_q) state_q <= StCollect;
          end
        end
        StCollect: begin
          if (dec_out_valid) begin
            out_count_q <= out_count_q + 3'd1;
            if (out_count_q == 3'd3) state_q <= StDone;
          end
        end
        StDone: begin
          state_q  <= StIdle;
          blocks_o <= blocks_o + 16'd1;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Capture the stimulus and the result
  always_ff @(posedge clk) begin
    if (state_q == StIdle) begin
      block_q <= block_i;
      sector_q <= sector_i;
      tag_q <= tag_i;
    end
    if (state_q == StResult && comp_out_valid) begin
      size_q  <= comp_out_size;
      image_q <= comp_out_image;
    end
  end

  assign done_o = state_q == StDone;

endmodule
