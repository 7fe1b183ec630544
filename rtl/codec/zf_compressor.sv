// Block compressor

module zf_compressor
  import zf_pkg::WORD_W, zf_pkg::BLOCK_WORDS, zf_pkg::SEG_W, zf_pkg::SIZE_W, zf_pkg::BACKREF_W;
  import zf_pkg::IMAGE_SEGS, zf_pkg::IMAGE_WORDS, zf_pkg::SIZE_RAW, zf_pkg::zf_word_type_e;
  import zf_pkg::WORD_ZERO, zf_pkg::WORD_REPEAT, zf_pkg::WORD_BACKREF, zf_pkg::WORD_LITERAL;
#(
    parameter  int unsigned TAG_W      = 8,
    localparam int unsigned BEAT_WORDS = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic [BEAT_WORDS*WORD_W-1:0] in_data,
    input  logic [            TAG_W-1:0] in_tag,

    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [          SIZE_W-1:0] out_size,
    output logic [IMAGE_SEGS*SEG_W-1:0] out_image,
    output logic [           TAG_W-1:0] out_tag
);

  localparam int unsigned BEATS = BLOCK_WORDS / BEAT_WORDS;
  localparam int unsigned BEAT_INDEX_W = $clog2(BEATS);
  localparam int unsigned LANE_W = $clog2(BEAT_WORDS);
  localparam int unsigned LANE_COUNT_W = $clog2(BEAT_WORDS + 1);
  localparam int unsigned TYPE_W = $bits(zf_word_type_e);
  localparam int unsigned MAP_WORDS = BLOCK_WORDS * TYPE_W / WORD_W;
  localparam int unsigned LITERAL_SLOTS = IMAGE_WORDS - MAP_WORDS;
  localparam int unsigned INDEX_WORDS = BLOCK_WORDS * BACKREF_W / WORD_W;
  localparam int unsigned SEG_WORDS = SEG_W / WORD_W;
  localparam int unsigned COUNT_W = $clog2(BLOCK_WORDS + 1);
  localparam int unsigned LENGTH_W = $clog2(MAP_WORDS + BLOCK_WORDS + INDEX_WORDS + SEG_WORDS);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(BEATS - 1);

  // Lowest set bit of a match vector, as a balanced tree
  function automatic logic [BACKREF_W-1:0] lowest_match(input logic [BLOCK_WORDS-1:0] candidates);
    logic [BLOCK_WORDS-1:0] found;
    logic [BLOCK_WORDS-1:0][BACKREF_W-1:0] index;
    found = candidates;
    for (int node = 0; node < BLOCK_WORDS; node++) index[node] = '0;
    for (int level = 0; level < BACKREF_W; level++) begin
      for (int node = 0; node < (BLOCK_WORDS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | BACKREF_W'(1 << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return index[0];
  endfunction

  // Flow control
  logic advance;
  logic in_fire;
  logic pack_accept;
  logic pack_done_q;
  logic finish_fire;

  // Gated clocks of the stage registers
  logic capture_clk;
  logic compare_clk;
  logic classify_clk;
  logic pack_clk;
  logic result_clk;

  // A finished block waits in the pack stage while the previous result is still held, so the
  // whole pipeline stops. The stall uses registered state only, which keeps out_ready off the
  // in_ready path.
  assign advance = !(pack_done_q && out_valid);
  assign in_ready = advance;
  assign in_fire = in_valid && in_ready;
  assign finish_fire = pack_done_q && (!out_valid || out_ready);

  // Capture stage
  logic [BEAT_INDEX_W-1:0] beat_count_q;
  logic capture_valid_q;
  logic [BEAT_INDEX_W-1:0] capture_beat_q;
  logic [BEAT_WORDS-1:0][WORD_W-1:0] capture_words_q;
  logic [BLOCK_WORDS-1:0][WORD_W-1:0] block_words_q;
  logic [TAG_W-1:0] capture_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      capture_valid_q <= 1'b0;
    end else begin
      if (in_fire) beat_count_q <= beat_count_q + 1'b1;
      if (advance) capture_valid_q <= in_valid;
    end
  end

  // Gate each stage's registers, which load only when the stage takes a beat
  zf_clock_gate u_capture_gate (
      .clk_i        (clk),
      .enable_i     (in_fire),
      .test_enable_i(1'b0),
      .clk_o        (capture_clk)
  );

  always_ff @(posedge capture_clk) begin
    if (in_fire) begin
      capture_beat_q <= beat_count_q;
      for (int lane = 0; lane < BEAT_WORDS; lane++) begin
        capture_words_q[lane] <= in_data[lane*WORD_W+:WORD_W];
        block_words_q[{beat_count_q, LANE_W'(lane)}] <= in_data[lane*WORD_W+:WORD_W];
      end
      if (beat_count_q == '0) capture_tag_q <= in_tag;
    end
  end

  // Compare stage
  logic compare_valid_q;
  logic [BEAT_INDEX_W-1:0] compare_beat_q;
  logic [BEAT_WORDS-1:0][BLOCK_WORDS-1:0] compare_match_d;
  logic [BEAT_WORDS-1:0][BLOCK_WORDS-1:0] compare_match_q;
  logic [BEAT_WORDS-1:0] compare_zero_q;

  // Compare every new word with every earlier word of the block
  always_comb begin
    for (int lane = 0; lane < BEAT_WORDS; lane++) begin
      for (int word = 0; word < BLOCK_WORDS; word++) begin
        compare_match_d[lane][word] = (capture_words_q[lane] == block_words_q[word])
            && (BACKREF_W'(word) < {capture_beat_q, LANE_W'(lane)});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) compare_valid_q <= 1'b0;
    else if (advance) compare_valid_q <= capture_valid_q;
  end

  // Gate the compare registers
  zf_clock_gate u_compare_gate (
      .clk_i        (clk),
      .enable_i     (advance && capture_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (compare_clk)
  );

  always_ff @(posedge compare_clk) begin
    if (advance && capture_valid_q) begin
      compare_beat_q <= capture_beat_q;
      for (int lane = 0; lane < BEAT_WORDS; lane++) begin
        compare_match_q[lane] <= compare_match_d[lane];
        compare_zero_q[lane]  <= capture_words_q[lane] == '0;
      end
    end
  end

  // Classify stage
  logic classify_valid_q;
  logic [BEAT_INDEX_W-1:0] classify_beat_q;
  zf_word_type_e [BEAT_WORDS-1:0] classify_type_d;
  zf_word_type_e [BEAT_WORDS-1:0] classify_type_q;
  logic [BEAT_WORDS-1:0][BACKREF_W-1:0] classify_index_d;
  logic [BEAT_WORDS-1:0][BACKREF_W-1:0] classify_index_q;
  logic [BEAT_WORDS-1:0][LANE_W-1:0] literal_offset_d;
  logic [BEAT_WORDS-1:0][LANE_W-1:0] literal_offset_q;
  logic [BEAT_WORDS-1:0][LANE_W-1:0] reference_offset_d;
  logic [BEAT_WORDS-1:0][LANE_W-1:0] reference_offset_q;
  logic [LANE_COUNT_W-1:0] beat_literals_d;
  logic [LANE_COUNT_W-1:0] beat_literals_q;
  logic [LANE_COUNT_W-1:0] beat_references_d;
  logic [LANE_COUNT_W-1:0] beat_references_q;

  // Pick the type by priority and count literals and references ahead of each lane
  always_comb begin
    logic [BACKREF_W-1:0] position;
    logic repeats;
    beat_literals_d   = '0;
    beat_references_d = '0;
    for (int lane = 0; lane < BEAT_WORDS; lane++) begin
      position = {compare_beat_q, LANE_W'(lane)};
      repeats = (position != '0) && compare_match_q[lane][position-1'b1];
      classify_index_d[lane] = lowest_match(compare_match_q[lane]);
      if (compare_zero_q[lane]) classify_type_d[lane] = WORD_ZERO;
      else if (repeats) classify_type_d[lane] = WORD_REPEAT;
      else if (compare_match_q[lane] != '0) classify_type_d[lane] = WORD_BACKREF;
      else classify_type_d[lane] = WORD_LITERAL;

      literal_offset_d[lane]   = beat_literals_d[LANE_W-1:0];
      reference_offset_d[lane] = beat_references_d[LANE_W-1:0];
      if (classify_type_d[lane] == WORD_LITERAL) beat_literals_d = beat_literals_d + 1'b1;
      if (classify_type_d[lane] == WORD_BACKREF) beat_references_d = beat_references_d + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) classify_valid_q <= 1'b0;
    else if (advance) classify_valid_q <= compare_valid_q;
  end

  // Gate the classify registers
  zf_clock_gate u_classify_gate (
      .clk_i        (clk),
      .enable_i     (advance && compare_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (classify_clk)
  );

  always_ff @(posedge classify_clk) begin
    if (advance && compare_valid_q) begin
      classify_beat_q   <= compare_beat_q;
      beat_literals_q   <= beat_literals_d;
      beat_references_q <= beat_references_d;
      for (int lane = 0; lane < BEAT_WORDS; lane++) begin
        classify_type_q[lane] <= classify_type_d[lane];
        classify_index_q[lane] <= classify_index_d[lane];
        literal_offset_q[lane] <= literal_offset_d[lane];
        reference_offset_q[lane] <= reference_offset_d[lane];
      end
    end
  end

  // Pack stage
  // The literal and reference counts are kept one-hot, so placing a lane is a lookup of
  // the count shifted by the lane offset rather than an add and compare.
  logic first_beat;
  logic [BLOCK_WORDS:0] literal_base;
  logic [BLOCK_WORDS-1:0] reference_base;
  logic [BEAT_WORDS-1:0][WORD_W-1:0] lane_words;
  logic [BEAT_WORDS-1:0][BLOCK_WORDS:0] literal_place;
  logic [BEAT_WORDS-1:0][BLOCK_WORDS-1:0] reference_place;
  logic [LITERAL_SLOTS-1:0] literal_load;
  logic [LITERAL_SLOTS-1:0][WORD_W-1:0] literal_data;
  logic [BLOCK_WORDS-1:0] index_load;
  logic [BLOCK_WORDS-1:0][BACKREF_W-1:0] index_data;
  logic [BLOCK_WORDS:0] pack_literal_count_q;
  logic [BLOCK_WORDS-1:0] pack_reference_count_q;
  logic [LITERAL_SLOTS-1:0][WORD_W-1:0] pack_literals_q;
  logic [BLOCK_WORDS-1:0][BACKREF_W-1:0] pack_indices_q;
  logic [BLOCK_WORDS*TYPE_W-1:0] pack_type_map_q;
  logic [TAG_W-1:0] pack_tag_q;

  assign pack_accept = advance && classify_valid_q;
  assign first_beat = classify_beat_q == '0;
  assign literal_base = first_beat ? (BLOCK_WORDS + 1)'(1) : pack_literal_count_q;
  assign reference_base = first_beat ? BLOCK_WORDS'(1) : pack_reference_count_q;

  // Read back the beat's words; they stay in the block buffer for eight beats
  always_comb begin
    for (int lane = 0; lane < BEAT_WORDS; lane++) begin
      lane_words[lane] = block_words_q[{classify_beat_q, LANE_W'(lane)}];
      literal_place[lane] = literal_base << literal_offset_q[lane];
      reference_place[lane] = reference_base << reference_offset_q[lane];
    end
  end

  // Route each literal to its slot
  always_comb begin
    for (int slot = 0; slot < LITERAL_SLOTS; slot++) begin
      literal_load[slot] = 1'b0;
      literal_data[slot] = '0;
      for (int lane = 0; lane < BEAT_WORDS; lane++) begin
        if (classify_type_q[lane] == WORD_LITERAL && literal_place[lane][slot]) begin
          literal_load[slot] = 1'b1;
          literal_data[slot] = literal_data[slot] | lane_words[lane];
        end
      end
    end
  end

  // Route each reference index to its slot; clear the slots on the first beat
  always_comb begin
    for (int slot = 0; slot < BLOCK_WORDS; slot++) begin
      index_load[slot] = first_beat;
      index_data[slot] = '0;
      for (int lane = 0; lane < BEAT_WORDS; lane++) begin
        if (classify_type_q[lane] == WORD_BACKREF && reference_place[lane][slot]) begin
          index_load[slot] = 1'b1;
          index_data[slot] = index_data[slot] | classify_index_q[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pack_done_q <= 1'b0;
    else
      pack_done_q <= (pack_done_q && !finish_fire) || (pack_accept && classify_beat_q == LAST_BEAT);
  end

  // Gate the pack registers
  zf_clock_gate u_pack_gate (
      .clk_i        (clk),
      .enable_i     (pack_accept),
      .test_enable_i(1'b0),
      .clk_o        (pack_clk)
  );

  always_ff @(posedge pack_clk) begin
    if (pack_accept) begin
      pack_literal_count_q   <= literal_base << beat_literals_q;
      pack_reference_count_q <= reference_base << beat_references_q;
      for (int lane = 0; lane < BEAT_WORDS; lane++) begin
        pack_type_map_q[{classify_beat_q, LANE_W'(lane)}*TYPE_W+:TYPE_W] <= classify_type_q[lane];
      end
      for (int slot = 0; slot < LITERAL_SLOTS; slot++) begin
        if (literal_load[slot]) pack_literals_q[slot] <= literal_data[slot];
      end
      for (int slot = 0; slot < BLOCK_WORDS; slot++) begin
        if (index_load[slot]) pack_indices_q[slot] <= index_data[slot];
      end
      if (first_beat) pack_tag_q <= capture_tag_q;
    end
  end

  // Finish stage
  logic [COUNT_W-1:0] literal_total;
  logic [LENGTH_W-1:0] index_words;
  logic [LENGTH_W-1:0] image_length;
  logic [LENGTH_W-1:0] image_segments;
  logic image_raw;
  logic [SIZE_W-1:0] finish_size;
  logic [BLOCK_WORDS*BACKREF_W-1:0] index_string;
  logic [IMAGE_SEGS*SEG_W-1:0] finish_image;

  // Size the image from the counts
  always_comb begin
    literal_total = '0;
    for (int count = 0; count <= BLOCK_WORDS; count++) begin
      if (pack_literal_count_q[count]) literal_total = literal_total | COUNT_W'(count);
    end
    index_words = '0;
    for (int count = 0; count < BLOCK_WORDS; count++) begin
      if (pack_reference_count_q[count]) begin
        index_words = index_words | LENGTH_W'((count * BACKREF_W + WORD_W - 1) / WORD_W);
      end
    end
    image_length = LENGTH_W'(MAP_WORDS) + LENGTH_W'(literal_total) + index_words;
    image_segments = (image_length + LENGTH_W'(SEG_WORDS - 1)) >> $clog2(SEG_WORDS);
    image_raw = image_segments > LENGTH_W'(IMAGE_SEGS);
    if (pack_literal_count_q[0]) finish_size = '0;
    else if (image_raw) finish_size = SIZE_RAW;
    else finish_size = image_segments[SIZE_W-1:0];
  end

  // Lay out type map, literals and index string
  always_comb begin
    logic [WORD_W-1:0] image_word;
    for (int slot = 0; slot < BLOCK_WORDS; slot++) begin
      index_string[slot*BACKREF_W+:BACKREF_W] = pack_indices_q[slot];
    end
    for (int word = 0; word < IMAGE_WORDS; word++) begin
      image_word = '0;
      if (word < MAP_WORDS) begin
        image_word = pack_type_map_q[word*WORD_W+:WORD_W];
      end else if ((pack_literal_count_q >> (word - MAP_WORDS + 1)) != '0) begin
        image_word = pack_literals_q[word-MAP_WORDS];
      end else begin
        for (int part = 0; part < INDEX_WORDS; part++) begin
          if (word - MAP_WORDS >= part && pack_literal_count_q[word-MAP_WORDS-part]) begin
            image_word = image_word | index_string[part*WORD_W+:WORD_W];
          end
        end
      end
      finish_image[word*WORD_W+:WORD_W] = image_raw ? '0 : image_word;
    end
  end

  // Result register
  // out_valid rises five cycles after the handshake of the last beat: capture, compare,
  // classify, pack and finish.
  logic out_valid_q;
  logic [SIZE_W-1:0] out_size_q;
  logic [IMAGE_SEGS*SEG_W-1:0] out_image_q;
  logic [TAG_W-1:0] out_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else if (finish_fire) out_valid_q <= 1'b1;
    else if (out_ready) out_valid_q <= 1'b0;
  end

  // Gate the result register
  zf_clock_gate u_result_gate (
      .clk_i        (clk),
      .enable_i     (finish_fire),
      .test_enable_i(1'b0),
      .clk_o        (result_clk)
  );

  always_ff @(posedge result_clk) begin
    if (finish_fire) begin
      out_size_q  <= finish_size;
      out_image_q <= finish_image;
      out_tag_q   <= pack_tag_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_size  = out_size_q;
  assign out_image = out_image_q;
  assign out_tag   = out_tag_q;

endmodule
