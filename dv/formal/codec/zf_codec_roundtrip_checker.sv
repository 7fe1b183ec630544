// Codec round-trip checker

module zf_codec_roundtrip_checker #(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned CYCLE_LIMIT = 40,
    parameter int unsigned RESULT_LIMIT = 15
) (
    input logic             clk,
    input logic             rst_n,
    input logic             start,
    input logic             done,
    input logic [   1023:0] block,
    input logic             sector,
    input logic [TAG_W-1:0] tag,
    input logic             comp_out_valid,
    input logic             comp_out_ready,
    input logic [      2:0] comp_out_size,
    input logic [TAG_W-1:0] comp_out_tag,
    input logic             dec_out_valid,
    input logic             dec_out_ready,
    input logic [    255:0] dec_out_data,
    input logic [      1:0] dec_out_index,
    input logic             dec_out_last,
    input logic             dec_out_error,
    input logic [TAG_W-1:0] dec_out_tag
);

  localparam int unsigned Words = 32;
  localparam int unsigned WordW = 32;
  localparam int unsigned SegW = 256;
  localparam int unsigned IndexW = 5;
  localparam int unsigned MaxImageWords = 24;

  // Count literals and back-references of the block
  logic [5:0] literals;
  logic [5:0] backrefs;
  logic [5:0] length;
  logic all_zero;
  logic [2:0] expected_size;

  always_comb begin
    logic [WordW-1:0] word;
    logic seen;
    literals = '0;
    backrefs = '0;
    for (int i = 0; i < Words; i++) begin
      word = block[WordW*i+:WordW];
      seen = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (block[WordW*j+:WordW] == word) seen = 1'b1;
      end
      if (word != '0 && !(i > 0 && block[WordW*(i-1)+:WordW] == word)) begin
        if (seen) backrefs = backrefs + 6'd1;
        else literals = literals + 6'd1;
      end
    end
  end

  function automatic logic [5:0] index_words(logic [5:0] count);
    int unsigned bits;
    bits = int'(count) * IndexW;
    return 6'((bits + WordW - 1) / WordW);
  endfunction

  // Keep the sum in six bits: at most 2 + 32 + 5 words
  assign length   = 6'd2 + literals + index_words(backrefs);
  assign all_zero = block == '0;

  always_comb begin
    if (all_zero) expected_size = 3'd0;
    else if (length <= 6'(MaxImageWords)) expected_size = 3'((length + 6'd7) >> 3);
    else expected_size = 3'd4;
  end

  // Track the output beats of the block
  logic comp_handshake;
  logic dec_handshake;
  logic [1:0] beat_q;
  logic [3:0] quarters_q;
  logic [1023:0] result_q;
  logic [7:0] cycles_q;
  logic result_seen_q;
  logic [1:0] expected_index;

  assign comp_handshake = comp_out_valid && comp_out_ready;
  assign dec_handshake  = dec_out_valid && dec_out_ready;

  always_comb begin
    unique case (beat_q)
      2'd0: expected_index = {sector, 1'b0};
      2'd1: expected_index = {sector, 1'b1};
      2'd2: expected_index = sector ? 2'd0 : 2'd2;
      default: expected_index = sector ? 2'd1 : 2'd3;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      beat_q <= '0;
      quarters_q <= '0;
      cycles_q <= '0;
      result_seen_q <= 1'b0;
    end else begin
      if (cycles_q != 8'hff) cycles_q <= cycles_q + 8'd1;
      if (comp_handshake) result_seen_q <= 1'b1;
      if (dec_handshake) begin
        beat_q <= beat_q + 2'd1;
        quarters_q[dec_out_index] <= 1'b1;
      end
    end
    if (dec_handshake) result_q[SegW*dec_out_index+:SegW] <= dec_out_data;
  end

  // Size and tag of the compressor result
  assert property (@(posedge clk) !(rst_n && comp_handshake) || comp_out_size == expected_size);
  assert property (@(posedge clk) !(rst_n && comp_handshake) ||
                   ((comp_out_size <= 3'd3) == (length <= 6'(MaxImageWords))));
  assert property (@(posedge clk) !(rst_n && comp_handshake) ||
                   ((comp_out_size == 3'd0) == all_zero));
  assert property (@(posedge clk) !(rst_n && comp_handshake) || comp_out_tag == tag);

  // Order, last flag, error and tag of every output beat
  assert property (@(posedge clk) !(rst_n && dec_handshake) || dec_out_index == expected_index);
  assert property (@(posedge clk) !(rst_n && dec_handshake) || dec_out_last == (beat_q == 2'd3));
  assert property (@(posedge clk) !(rst_n && dec_handshake) || !dec_out_error);
  assert property (@(posedge clk) !(rst_n && dec_handshake) || dec_out_tag == tag);

  // Rebuilt block equals the input
  assert property (@(posedge clk) !(rst_n && done) || quarters_q == 4'hf);
  assert property (@(posedge clk) !(rst_n && done) || result_q == block);

  // Bound the compressor result and the round trip
  assert property (@(posedge clk) !rst_n || result_seen_q || cycles_q <= 8'(RESULT_LIMIT));
  assert property (@(posedge clk) !rst_n || cycles_q <= 8'(CYCLE_LIMIT));

endmodule
