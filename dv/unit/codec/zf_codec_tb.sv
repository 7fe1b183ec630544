// Codec unit testbench top

module zf_codec_tb #(
    parameter int unsigned TAG_W = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    // Compressor under test
    input  logic             comp_in_valid,
    output logic             comp_in_ready,
    input  logic [    127:0] comp_in_data,
    input  logic [TAG_W-1:0] comp_in_tag,
    output logic             comp_out_valid,
    input  logic             comp_out_ready,
    output logic [      2:0] comp_out_size,
    output logic [    767:0] comp_out_image,
    output logic [TAG_W-1:0] comp_out_tag,
    // Decompressor under test
    input  logic             dec_cmd_valid,
    output logic             dec_cmd_ready,
    input  logic [      2:0] dec_cmd_size,
    input  logic             dec_cmd_sector,
    input  logic [TAG_W-1:0] dec_cmd_tag,
    input  logic             dec_seg_valid,
    output logic             dec_seg_ready,
    input  logic [    255:0] dec_seg_data,
    output logic             dec_out_valid,
    input  logic             dec_out_ready,
    output logic [    255:0] dec_out_data,
    output logic [      1:0] dec_out_index,
    output logic             dec_out_last,
    output logic             dec_out_error,
    output logic [TAG_W-1:0] dec_out_tag,
    // Round-trip harness
    input  logic [   1023:0] rt_block,
    input  logic             rt_sector,
    input  logic [TAG_W-1:0] rt_tag,
    output logic             rt_done,
    output logic [     15:0] rt_blocks
);

  zf_compressor #(
      .TAG_W(TAG_W)
  ) u_compressor (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(comp_in_valid),
      .in_ready(comp_in_ready),
      .in_data(comp_in_data),
      .in_tag(comp_in_tag),
      .out_valid(comp_out_valid),
      .out_ready(comp_out_ready),
      .out_size(comp_out_size),
      .out_image(comp_out_image),
      .out_tag(comp_out_tag)
  );

  zf_decompressor #(
      .TAG_W(TAG_W)
  ) u_decompressor (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(dec_cmd_valid),
      .cmd_ready(dec_cmd_ready),
      .cmd_size(dec_cmd_size),
      .cmd_sector(dec_cmd_sector),
      .cmd_tag(dec_cmd_tag),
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

  zf_codec_roundtrip_harness #(
      .TAG_W(TAG_W)
  ) u_roundtrip (
      .clk(clk),
      .rst_n(rst_n),
      .block_i(rt_block),
      .sector_i(rt_sector),
      .tag_i(rt_tag),
      .done_o(rt_done),
      .blocks_o(rt_blocks)
  );

endmodule
