// Block decompressor

module zf_decompressor
  import zf_pkg::WORD_W, zf_pkg::BLOCK_WORDS, zf_pkg::SEG_W, zf_pkg::SEGS_PER_BLOCK;
  import zf_pkg::SIZE_W, zf_pkg::IMAGE_SEGS, zf_pkg::IMAGE_WORDS, zf_pkg::SIZE_RAW;
  import zf_pkg::zf_word_type_e;
#(
    parameter  int unsigned TAG_W     = 8,
    localparam int unsigned QUARTER_W = $clog2(SEGS_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    input  logic              cmd_valid,
    output logic              cmd_ready,
    input  logic [SIZE_W-1:0] cmd_size,
    input  logic              cmd_sector,
    input  logic [ TAG_W-1:0] cmd_tag,

    input  logic             seg_valid,
    output logic             seg_ready,
    input  logic [SEG_W-1:0] seg_data,

    output logic                 out_valid,
    input  logic                 out_ready,
    output logic [    SEG_W-1:0] out_data,
    output logic [QUARTER_W-1:0] out_index,
    output logic                 out_last,
    output logic                 out_error,
    output logic [    TAG_W-1:0] out_tag
);

  localparam int unsigned TYPE_W = $bits(zf_word_type_e);
  localparam int unsigned COUNT_W = $clog2(BLOCK_WORDS + 1);
  localparam int unsigned SEG_WORDS = SEG_W / WORD_W;
  localparam int unsigned MAP_WORDS = BLOCK_WORDS * TYPE_W / WORD_W;
  localparam int unsigned LITERAL_SLOTS = IMAGE_WORDS - MAP_WORDS;
  localparam int unsigned SOURCE_W = $clog2(LITERAL_SLOTS + 1);
  localparam int unsigned SEG_INDEX_W = $clog2(SEGS_PER_BLOCK);
  localparam int unsigned SLOT_W = $clog2(SEG_WORDS);
  localparam logic [QUARTER_W-1:0] LAST_QUARTER = QUARTER_W'(SEGS_PER_BLOCK - 1);

  // Flow control
  logic cmd_fire;
  logic seg_fire;
  logic fill_load;
  logic fill_free;
  logic fill_done;
  logic rank_fire;
  logic resolve_fire;
  logic hold_accept;
  logic emit_fire;
  logic hold_finish;

  // Gated clocks of the stage registers
  logic command_clk;
  logic fill_clk;
  logic rank_clk;
  logic hold_clk;
  logic out_clk;

  // Command stage
  logic command_valid_q;
  logic [SIZE_W-1:0] command_size_q;
  logic command_sector_q;
  logic [TAG_W-1:0] command_tag_q;

  assign cmd_ready = !command_valid_q;
  assign cmd_fire  = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) command_valid_q <= 1'b0;
    else if (cmd_fire) command_valid_q <= 1'b1;
    else if (fill_load) command_valid_q <= 1'b0;
  end

  // Gate each stage's registers, which load only when the stage takes data
  zf_clock_gate u_command_gate (
      .clk_i        (clk),
      .enable_i     (cmd_fire),
      .test_enable_i(1'b0),
      .clk_o        (command_clk)
  );

  always_ff @(posedge command_clk) begin
    if (cmd_fire) begin
      command_size_q   <= cmd_size;
      command_sector_q <= cmd_sector;
      command_tag_q    <= cmd_tag;
    end
  end

  // Fill stage
  logic fill_valid_q;
  logic [SIZE_W-1:0] fill_size_q;
  logic fill_sector_q;
  logic [TAG_W-1:0] fill_tag_q;
  logic [SIZE_W-1:0] fill_count_q;
  logic fill_ranked_q;
  logic fill_compressed;
  logic [SEG_INDEX_W-1:0] seg_slot;
  logic [SEGS_PER_BLOCK-1:0][SEG_W-1:0] fill_segs_q;
  logic fill_last_due;
  logic fill_complete;
  logic fill_bypass;
  logic [SEGS_PER_BLOCK-1:0][SEG_W-1:0] fill_block;

  // A block leaves the fill stage in the same cycle as the next one enters it, and the next
  // block's first segment may be written in that cycle too. Every term of seg_ready is
  // registered state, so seg_ready and cmd_ready never depend on out_ready.
  assign fill_compressed = fill_size_q != '0 && fill_size_q != SIZE_RAW;
  assign fill_last_due = fill_valid_q && fill_count_q + 1'b1 == fill_size_q;

  // Resolve a ranked block in the cycle its last segment arrives, which goes straight to the
  // resolve and hold stages. The next block then enters one cycle later, so that segment is
  // never taken as the next block's first.
  assign fill_complete = fill_valid_q && fill_count_q == fill_size_q
      && (fill_ranked_q || !fill_compressed);
  assign fill_bypass = fill_last_due && seg_valid && (fill_ranked_q || !fill_compressed);
  assign fill_done = fill_complete || fill_bypass;
  assign fill_free = !fill_valid_q || (fill_complete && hold_accept);
  assign fill_load = command_valid_q && fill_free;
  assign seg_ready = (fill_valid_q && fill_count_q != fill_size_q)
      || (fill_load && command_size_q != '0);
  assign seg_fire = seg_valid && seg_ready;
  assign seg_slot = fill_load ? '0 : fill_count_q[SEG_INDEX_W-1:0];

  // Rank the type map as segment 0 arrives
  assign rank_fire = seg_fire && seg_slot == '0
      && (fill_load ? command_size_q != SIZE_RAW : fill_compressed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q  <= 1'b0;
      fill_count_q  <= '0;
      fill_ranked_q <= 1'b0;
    end else begin
      if (fill_load) fill_valid_q <= 1'b1;
      else if (resolve_fire) fill_valid_q <= 1'b0;
      if (fill_load) fill_count_q <= SIZE_W'(seg_fire);
      else if (seg_fire) fill_count_q <= fill_count_q + 1'b1;
      if (fill_load) fill_ranked_q <= rank_fire;
      else if (rank_fire) fill_ranked_q <= 1'b1;
    end
  end

  // Gate the fill registers
  zf_clock_gate u_fill_gate (
      .clk_i        (clk),
      .enable_i     (fill_load || seg_fire),
      .test_enable_i(1'b0),
      .clk_o        (fill_clk)
  );

  always_ff @(posedge fill_clk) begin
    if (fill_load) begin
      fill_size_q   <= command_size_q;
      fill_sector_q <= command_sector_q;
      fill_tag_q    <= command_tag_q;
    end
    if (seg_fire) fill_segs_q[seg_slot] <= seg_data;
  end

  // Rank stage, from the type map in segment 0
  zf_word_type_e [BLOCK_WORDS-1:0] rank_kind_d;
  zf_word_type_e [BLOCK_WORDS-1:0] rank_kind_q;
  logic [BLOCK_WORDS-1:0][COUNT_W-1:0] rank_literal_d;
  logic [BLOCK_WORDS-1:0][COUNT_W-1:0] rank_literal_q;
  logic [BLOCK_WORDS-1:0][COUNT_W-1:0] rank_reference_d;
  logic [BLOCK_WORDS-1:0][COUNT_W-1:0] rank_reference_q;

  zf_decompressor_rank u_rank (
      .type_map       (seg_data[BLOCK_WORDS*TYPE_W-1:0]),
      .kind           (rank_kind_d),
      .literal_count  (rank_literal_d),
      .reference_count(rank_reference_d)
  );

  // Gate the rank registers
  zf_clock_gate u_rank_gate (
      .clk_i        (clk),
      .enable_i     (rank_fire),
      .test_enable_i(1'b0),
      .clk_o        (rank_clk)
  );

  always_ff @(posedge rank_clk) begin
    if (rank_fire) begin
      rank_kind_q      <= rank_kind_d;
      rank_literal_q   <= rank_literal_d;
      rank_reference_q <= rank_reference_d;
    end
  end

  // Resolve stage, fill to hold
  logic [IMAGE_SEGS*SEG_W-1:0] fill_image;
  logic [BLOCK_WORDS-1:0][SOURCE_W-1:0] resolve_source;
  logic [BLOCK_WORDS-1:0] resolve_word_error;
  logic resolve_format_error;

  // Take the segment at the fill count from the port, which is the last one of a bypassed block.
  // A block that has all its segments reads the port only past its size, where no word counts.
  always_comb begin
    for (int seg = 0; seg < SEGS_PER_BLOCK; seg++) begin
      fill_block[seg] = (fill_count_q == SIZE_W'(seg)) ? seg_data : fill_segs_q[seg];
    end
    for (int seg = 0; seg < IMAGE_SEGS; seg++) fill_image[seg*SEG_W+:SEG_W] = fill_block[seg];
  end

  zf_decompressor_resolve u_resolve (
      .image          (fill_image),
      .size           (fill_size_q),
      .kind           (rank_kind_q),
      .literal_count  (rank_literal_q),
      .reference_count(rank_reference_q),
      .source         (resolve_source),
      .word_error     (resolve_word_error),
      .format_error   (resolve_format_error)
  );

  // Hold stage, one block while its four beats go out
  // The first beat is valid two cycles after the last segment's handshake (rank runs as segment
  // 0 arrives), three cycles after it for size 1 and four after the command for size 0.
  logic hold_valid_q;
  logic [QUARTER_W-1:0] hold_beat_q;
  logic hold_raw_q;
  logic hold_sector_q;
  logic [TAG_W-1:0] hold_tag_q;
  logic [BLOCK_WORDS-1:0][SOURCE_W-1:0] hold_source_q;
  logic [BLOCK_WORDS-1:0] hold_word_error_q;
  logic hold_format_error_q;
  logic [SEGS_PER_BLOCK-1:0][SEG_W-1:0] hold_segs_q;
  logic skid_valid_q;

  assign emit_fire = hold_valid_q && !skid_valid_q;
  assign hold_finish = emit_fire && hold_beat_q == LAST_QUARTER;
  assign hold_accept = !hold_valid_q || hold_finish;
  assign resolve_fire = fill_done && hold_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_beat_q  <= '0;
    end else begin
      if (resolve_fire) hold_valid_q <= 1'b1;
      else if (hold_finish) hold_valid_q <= 1'b0;
      if (resolve_fire) hold_beat_q <= '0;
      else if (emit_fire) hold_beat_q <= hold_beat_q + 1'b1;
    end
  end

  // Load only the segments the block owns; a zero block keeps no data and no error
  // Gate the hold registers
  zf_clock_gate u_hold_gate (
      .clk_i        (clk),
      .enable_i     (resolve_fire),
      .test_enable_i(1'b0),
      .clk_o        (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    if (resolve_fire) begin
      hold_raw_q    <= fill_size_q == SIZE_RAW;
      hold_sector_q <= fill_sector_q;
      hold_tag_q    <= fill_tag_q;
      for (int seg = 0; seg < SEGS_PER_BLOCK; seg++) begin
        if (SIZE_W'(seg) < fill_size_q) hold_segs_q[seg] <= fill_block[seg];
      end
      if (fill_size_q != SIZE_RAW) begin
        for (int word = 0; word < BLOCK_WORDS; word++) begin
          hold_source_q[word] <= fill_compressed ? resolve_source[word] : '0;
        end
        hold_word_error_q   <= fill_compressed ? resolve_word_error : '0;
        hold_format_error_q <= fill_compressed && resolve_format_error;
      end
    end
  end

  // Emit stage, critical sector first
  logic [QUARTER_W-1:0] emit_quarter;
  logic [SEG_W-1:0] emit_data;
  logic emit_error;

  assign emit_quarter = {hold_beat_q[QUARTER_W-1] ^ hold_sector_q, hold_beat_q[QUARTER_W-2:0]};
  assign emit_error   = !hold_raw_q && (hold_format_error_q || hold_word_error_q != '0);

  // Select each word of the quarter from the literal section
  always_comb begin
    logic [SOURCE_W-1:0] source;
    logic [  WORD_W-1:0] word_data;
    for (int slot = 0; slot < SEG_WORDS; slot++) begin
      source = hold_source_q[{emit_quarter, SLOT_W'(slot)}];
      word_data = '0;
      for (int literal = 1; literal <= LITERAL_SLOTS; literal++) begin
        if (source == SOURCE_W'(literal)) begin
          word_data = word_data | hold_segs_q[(MAP_WORDS+literal-1)/SEG_WORDS]
              [((MAP_WORDS+literal-1)%SEG_WORDS)*WORD_W+:WORD_W];
        end
      end
      emit_data[slot*WORD_W+:WORD_W] = word_data;
    end
    if (hold_raw_q) emit_data = hold_segs_q[emit_quarter];
  end

  // Output register with a skid entry
  // The skid entry takes a beat that arrives while the output register waits, so the emit
  // stage can stop on registered state alone.
  logic out_valid_q;
  logic [SEG_W-1:0] out_data_q;
  logic [QUARTER_W-1:0] out_index_q;
  logic out_last_q;
  logic out_error_q;
  logic [TAG_W-1:0] out_tag_q;
  logic [SEG_W-1:0] skid_data_q;
  logic [QUARTER_W-1:0] skid_index_q;
  logic skid_last_q;
  logic skid_error_q;
  logic [TAG_W-1:0] skid_tag_q;
  logic out_open;
  logic out_take_emit;
  logic out_take_skid;
  logic skid_take_emit;

  assign out_open = !out_valid_q || out_ready;
  assign out_take_skid = out_open && skid_valid_q;
  assign out_take_emit = out_open && !skid_valid_q && emit_fire;
  assign skid_take_emit = !out_open && emit_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_open) out_valid_q <= skid_valid_q || emit_fire;
      if (out_take_skid) skid_valid_q <= 1'b0;
      else if (skid_take_emit) skid_valid_q <= 1'b1;
    end
  end

  // Gate the output and skid registers, which load only with a beat
  zf_clock_gate u_out_gate (
      .clk_i        (clk),
      .enable_i     (out_take_skid || emit_fire),
      .test_enable_i(1'b0),
      .clk_o        (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (out_take_skid) begin
      out_data_q  <= skid_data_q;
      out_index_q <= skid_index_q;
      out_last_q  <= skid_last_q;
      out_error_q <= skid_error_q;
      out_tag_q   <= skid_tag_q;
    end else if (out_take_emit) begin
      out_data_q  <= emit_data;
      out_index_q <= emit_quarter;
      out_last_q  <= hold_beat_q == LAST_QUARTER;
      out_error_q <= emit_error;
      out_tag_q   <= hold_tag_q;
    end
    if (skid_take_emit) begin
      skid_data_q  <= emit_data;
      skid_index_q <= emit_quarter;
      skid_last_q  <= hold_beat_q == LAST_QUARTER;
      skid_error_q <= emit_error;
      skid_tag_q   <= hold_tag_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_index = out_index_q;
  assign out_last  = out_last_q;
  assign out_error = out_error_q;
  assign out_tag   = out_tag_q;

endmodule
