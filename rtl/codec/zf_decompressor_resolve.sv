// Decompressor source resolve

module zf_decompressor_resolve
  import zf_pkg::WORD_W, zf_pkg::BLOCK_WORDS, zf_pkg::SEG_W, zf_pkg::SIZE_W, zf_pkg::BACKREF_W;
  import zf_pkg::IMAGE_SEGS, zf_pkg::IMAGE_WORDS, zf_pkg::zf_word_type_e;
  import zf_pkg::WORD_REPEAT, zf_pkg::WORD_BACKREF, zf_pkg::WORD_LITERAL;
#(
    localparam int unsigned TYPE_W = $bits(zf_word_type_e),
    localparam int unsigned COUNT_W = $clog2(BLOCK_WORDS + 1),
    localparam int unsigned MAP_WORDS = BLOCK_WORDS * TYPE_W / WORD_W,
    localparam int unsigned LITERAL_SLOTS = IMAGE_WORDS - MAP_WORDS,
    localparam int unsigned SOURCE_W = $clog2(LITERAL_SLOTS + 1)
) (
    input  logic          [IMAGE_SEGS*SEG_W-1:0]               image,
    input  logic          [          SIZE_W-1:0]               size,
    input  zf_word_type_e [     BLOCK_WORDS-1:0]               kind,
    input  logic          [     BLOCK_WORDS-1:0][ COUNT_W-1:0] literal_count,
    input  logic          [     BLOCK_WORDS-1:0][ COUNT_W-1:0] reference_count,
    output logic          [     BLOCK_WORDS-1:0][SOURCE_W-1:0] source,
    output logic          [     BLOCK_WORDS-1:0]               word_error,
    output logic                                               format_error
);

  localparam int unsigned INDEX_WORDS = BLOCK_WORDS * BACKREF_W / WORD_W;
  localparam int unsigned SEG_WORDS = SEG_W / WORD_W;
  localparam int unsigned LENGTH_W = $clog2(MAP_WORDS + BLOCK_WORDS + INDEX_WORDS + 1);

  logic [COUNT_W-1:0] literal_total;
  logic [COUNT_W-1:0] reference_total;
  logic [BLOCK_WORDS*BACKREF_W-1:0] index_string;
  logic [BLOCK_WORDS-1:0][BACKREF_W-1:0] rank_index;

  assign literal_total   = literal_count[BLOCK_WORDS-1];
  assign reference_total = reference_count[BLOCK_WORDS-1];

  // Pick the index string, which starts after the last literal
  always_comb begin
    index_string = '0;
    for (int literals = 0; literals <= LITERAL_SLOTS; literals++) begin
      for (int part = 0; part < INDEX_WORDS; part++) begin
        if (literal_total == COUNT_W'(literals) && MAP_WORDS + literals + part < IMAGE_WORDS) begin
          index_string[part*WORD_W+:WORD_W] = index_string[part*WORD_W+:WORD_W]
              | image[(MAP_WORDS+literals+part)*WORD_W+:WORD_W];
        end
      end
    end
    for (int rank = 0; rank < BLOCK_WORDS; rank++) begin
      rank_index[rank] = index_string[rank*BACKREF_W+:BACKREF_W];
    end
  end

  // Find each word's literal. A reference with inclusive count n takes index n - 1, and a
  // repeat shares the counts of the word it copies.
  always_comb begin
    logic [BACKREF_W-1:0] reference;
    logic [COUNT_W-1:0] target_count;
    logic target_literal;
    zf_word_type_e written;
    for (int word = 0; word < BLOCK_WORDS; word++) begin
      reference = '0;
      for (int rank = 0; rank < BLOCK_WORDS; rank++) begin
        if (reference_count[word] == COUNT_W'(rank + 1)) reference = reference | rank_index[rank];
      end
      target_count   = '0;
      target_literal = 1'b0;
      for (int other = 0; other < BLOCK_WORDS; other++) begin
        if (reference == BACKREF_W'(other)) begin
          target_count   = target_count | literal_count[other];
          target_literal = target_literal | (image[other*TYPE_W+:TYPE_W] == TYPE_W'(WORD_LITERAL));
        end
      end
      case (kind[word])
        WORD_LITERAL: source[word] = literal_count[word][SOURCE_W-1:0];
        WORD_BACKREF: source[word] = target_count[SOURCE_W-1:0];
        default:      source[word] = '0;
      endcase
      written = zf_word_type_e'(image[word*TYPE_W+:TYPE_W]);
      word_error[word] = written == WORD_BACKREF
          && (reference >= BACKREF_W'(word) || !target_literal);
    end
  end

  // Check the length against the size and the type of word 0
  always_comb begin
    logic [LENGTH_W-1:0] index_words;
    logic [LENGTH_W-1:0] image_length;
    index_words = '0;
    for (int count = 0; count <= BLOCK_WORDS; count++) begin
      if (reference_total == COUNT_W'(count)) begin
        index_words = LENGTH_W'((count * BACKREF_W + WORD_W - 1) / WORD_W);
      end
    end
    image_length = LENGTH_W'(MAP_WORDS) + LENGTH_W'(literal_total) + index_words;
    format_error = image[TYPE_W-1:0] == TYPE_W'(WORD_REPEAT)
        || image_length > LENGTH_W'(SEG_WORDS) * LENGTH_W'(size);
  end

endmodule
