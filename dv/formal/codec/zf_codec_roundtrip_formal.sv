// Codec round-trip proof top

module zf_codec_roundtrip_formal #(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned RESET_CYCLES = 2,
    parameter int unsigned CYCLE_LIMIT = 30,
    parameter int unsigned RESULT_LIMIT = 15,
    parameter bit REDUCED = 1'b0,
    parameter int unsigned HEAD_WORDS = 8,
    parameter int unsigned FIXED_WORDS = 0
) (
    input logic             clk,
    input logic [   1023:0] block_i,
    input logic             sector_i,
    input logic [TAG_W-1:0] tag_i
);

  // The proof needs a known first cycle to place the reset; the design starts from any state
  /* verilator lint_off PROCASSINIT */
  logic [7:0] cycle_q = '0;
  /* verilator lint_on PROCASSINIT */
  localparam int unsigned FinishCycle = RESET_CYCLES + CYCLE_LIMIT + 1;

  logic rst_n;
  logic [15:0] blocks;
  logic [1023:0] block;

  // Count cycles from the initial state
  always_ff @(posedge clk) begin
    if (cycle_q != 8'hff) cycle_q <= cycle_q + 8'd1;
  end

  assign rst_n = cycle_q >= 8'(RESET_CYCLES);

  // Narrow the block space when the full one does not close
  if (REDUCED) begin : g_reduced
    zf_codec_formal_reduce #(
        .HEAD_WORDS (HEAD_WORDS),
        .FIXED_WORDS(FIXED_WORDS)
    ) u_reduce (
        .block_i(block_i),
        .block_o(block)
    );
  end else begin : g_full
    assign block = block_i;
  end

  zf_codec_roundtrip_harness #(
      .TAG_W(TAG_W),
      .CYCLE_LIMIT(CYCLE_LIMIT),
      .RESULT_LIMIT(RESULT_LIMIT)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .block_i(block),
      .sector_i(sector_i),
      .tag_i(tag_i),
      // Completion is counted through blocks_o
      /* verilator lint_off PINCONNECTEMPTY */
      .done_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .blocks_o(blocks)
  );

  // Require the first round trip to have finished
  assert property (@(posedge clk) cycle_q != 8'(FinishCycle) || blocks != '0);

endmodule
