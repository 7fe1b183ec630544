// Decompressor word ranks

module zf_decompressor_rank
  import zf_pkg::BLOCK_WORDS, zf_pkg::zf_word_type_e;
  import zf_pkg::WORD_REPEAT, zf_pkg::WORD_BACKREF, zf_pkg::WORD_LITERAL;
#(
    localparam int unsigned TYPE_W  = $bits(zf_word_type_e),
    localparam int unsigned COUNT_W = $clog2(BLOCK_WORDS + 1)
) (
    input  logic          [BLOCK_WORDS*TYPE_W-1:0]              type_map,
    output zf_word_type_e [       BLOCK_WORDS-1:0]              kind,
    output logic          [       BLOCK_WORDS-1:0][COUNT_W-1:0] literal_count,
    output logic          [       BLOCK_WORDS-1:0][COUNT_W-1:0] reference_count
);

  localparam int unsigned LEVELS = $clog2(BLOCK_WORDS);

  // Scan the type map in log2(BLOCK_WORDS) levels. At each level the upper half of every
  // block adds the counts of the last word of the lower half, and a repeat takes the kind
  // of that word, so each word ends with inclusive counts and the kind of the word it copies.
  always_comb begin
    for (int word = 0; word < BLOCK_WORDS; word++) begin
      kind[word] = zf_word_type_e'(type_map[word*TYPE_W+:TYPE_W]);
      literal_count[word] = COUNT_W'(kind[word] == WORD_LITERAL);
      reference_count[word] = COUNT_W'(kind[word] == WORD_BACKREF);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int word = 0; word < BLOCK_WORDS; word++) begin
        if (((word >> level) & 1) == 1) begin
          literal_count[word] = literal_count[word] + literal_count[((word>>level)<<level)-1];
          reference_count[word] = reference_count[word] + reference_count[((word>>level)<<level)-1];
          if (kind[word] == WORD_REPEAT) kind[word] = kind[((word>>level)<<level)-1];
        end
      end
    end
  end

endmodule
