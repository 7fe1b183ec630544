// Compressor checker

module zf_compressor_checker
  import zf_pkg::WORD_W, zf_pkg::BLOCK_WORDS, zf_pkg::SEG_W, zf_pkg::SIZE_W;
  import zf_pkg::IMAGE_SEGS, zf_pkg::SIZE_RAW, zf_pkg::zf_word_type_e;
  import zf_pkg::WORD_REPEAT, zf_pkg::WORD_LITERAL;
#(
    parameter  int unsigned TAG_W        = 8,
    localparam int unsigned BEAT_WORDS   = 4,
    localparam int unsigned BEAT_INDEX_W = $clog2(BLOCK_WORDS / BEAT_WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic                         in_valid,
    input logic                         in_ready,
    input logic [BEAT_WORDS*WORD_W-1:0] in_data,
    input logic [            TAG_W-1:0] in_tag,

    input logic                        out_valid,
    input logic                        out_ready,
    input logic [          SIZE_W-1:0] out_size,
    input logic [IMAGE_SEGS*SEG_W-1:0] out_image,
    input logic [           TAG_W-1:0] out_tag,

    input logic [BEAT_INDEX_W-1:0] beat_count,
    input logic                    pack_done,
    input logic [   BLOCK_WORDS:0] pack_literal_count,
    input logic [ BLOCK_WORDS-1:0] pack_reference_count
);

  localparam int unsigned TYPE_W = $bits(zf_word_type_e);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = '1;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned TAGS_HELD = 4;

  logic in_fire;
  logic out_fire;
  logic block_in;
  logic [PENDING_W-1:0] pending_q;
  logic block_start;
  logic [PENDING_W:0] started_q;
  logic [PENDING_W:0] queue_tail;
  logic [TAGS_HELD-1:0][TAG_W-1:0] queue_tag_q;

  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign block_in = in_fire && beat_count == LAST_BEAT;
  assign block_start = in_fire && beat_count == '0;
  assign queue_tail = started_q - (PENDING_W + 1)'(out_fire);

  // Count blocks taken in and not yet handed out
  always_ff @(posedge clk) begin
    if (!rst_n) pending_q <= '0;
    else pending_q <= pending_q + PENDING_W'(block_in) - PENDING_W'(out_fire);
  end

  // Keep the tag of every block started and not yet handed out, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= '0;
    else started_q <= queue_tail + (PENDING_W + 1)'(block_start);
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      for (int entry = 0; entry < TAGS_HELD - 1; entry++)
      queue_tag_q[entry] <= queue_tag_q[entry+1];
    end
    if (block_start && queue_tail < (PENDING_W + 1)'(TAGS_HELD)) begin
      queue_tag_q[queue_tail[PENDING_W-1:0]] <= in_tag;
    end
  end

  // Input beats
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_tag
  ))
  else $error("%m: input beat changed or dropped before in_ready");

  // Result handshake
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      {out_size, out_image, out_tag}
  ))
  else $error("%m: result changed or dropped before out_ready");

  handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
  ))
  else $error("%m: handshake unknown");

  // Result contents
  tag_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && started_q != '0 |-> out_tag == queue_tag_q[0])
  else $error("%m: tag of another block");

  started_bound :
  assert property (@(posedge clk) disable iff (!rst_n) started_q <= (PENDING_W + 1)'(TAGS_HELD - 1))
  else $error("%m: more blocks in flight than stages");

  size_legal :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_size <= SIZE_RAW)
  else $error("%m: size %0d out of range", out_size);

  empty_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_size == '0 || out_size == SIZE_RAW) |-> out_image == '0)
  else $error("%m: image not zero for size %0d", out_size);

  padding_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_size != '0 && out_size < SIZE_W'(IMAGE_SEGS)
      |-> (out_image >> (SEG_W * out_size)) == '0)
  else $error("%m: image bits past segment %0d", out_size);

  map_sane :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_size != '0 && out_size != SIZE_RAW
      |-> out_image[TYPE_W-1:0] != TYPE_W'(WORD_REPEAT) && literal_in_map(
      out_image[BLOCK_WORDS*TYPE_W-1:0]
  ))
  else $error("%m: type map with a repeat at word 0 or without a literal");

  // Flow and latency
  free_flow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(out_ready) |-> in_ready)
  else $error("%m: in_ready low although out_ready was high");

  // Count the latency in a shift register that rests while empty, so that the checker holds
  // still in an idle slice. Bit k is set k + 1 cycles after the last beat if the output was ready
  // in every cycle since.
  logic [LATENCY-1:0] result_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_due_q <= '0;
    end else if (result_due_q != '0 || block_in) begin
      result_due_q <= {result_due_q[LATENCY-2:0] & {(LATENCY - 1){out_ready}}, block_in};
    end
  end

  result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_due_q[LATENCY-1] |-> out_valid)
  else $error("%m: no result %0d cycles after the last beat", LATENCY);

  result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> pending_q != '0)
  else $error("%m: result without a block");

  pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= PENDING_W'(2))
  else $error("%m: more than two finished blocks held");

  // Pack counts
  counts_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) pack_done |-> $onehot(
      pack_literal_count
  ) && $onehot(
      pack_reference_count
  ))
  else $error("%m: pack counts not one-hot");

  stall_seen :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  raw_seen :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && out_size == SIZE_RAW);

  full_image_seen :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && out_size == SIZE_W'(IMAGE_SEGS));

  // Any literal in a type map
  function automatic logic literal_in_map(input logic [BLOCK_WORDS*TYPE_W-1:0] type_map);
    logic found;
    found = 1'b0;
    for (int word = 0; word < BLOCK_WORDS; word++) begin
      found = found | (type_map[word*TYPE_W+:TYPE_W] == TYPE_W'(WORD_LITERAL));
    end
    return found;
  endfunction

endmodule
