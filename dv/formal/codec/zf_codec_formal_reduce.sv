// Reduced block space for the round-trip proof

// Only the kind and symbol bits of the free input are used
/* verilator lint_off UNUSEDSIGNAL */
module zf_codec_formal_reduce #(
    parameter int unsigned HEAD_WORDS  = 8,
    parameter int unsigned FIXED_WORDS = 0
) (
    input  logic [1023:0] block_i,
    output logic [1023:0] block_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Words = 32;
  localparam int unsigned WordW = 32;

  logic [Words*2-1:0] kind;
  logic [  WordW-1:0] symbol_a;
  logic [  WordW-1:0] symbol_b;

  // Draw the kinds and the two symbols from separate input bits
  assign kind = block_i[0+:Words*2];
  assign symbol_a = block_i[1024-WordW+:WordW];
  assign symbol_b = block_i[1024-2*WordW+:WordW];

  // Make head words zero, their position plus one or a symbol, the next FIXED_WORDS their position plus one, the rest zero
  always_comb begin
    for (int i = 0; i < Words; i++) begin
      if (i < HEAD_WORDS) begin
        unique case (kind[2*i+:2])
          2'd0: block_o[WordW*i+:WordW] = '0;
          2'd1: block_o[WordW*i+:WordW] = WordW'(i + 1);
          2'd2: block_o[WordW*i+:WordW] = symbol_a;
          default: block_o[WordW*i+:WordW] = symbol_b;
        endcase
      end else if (i < HEAD_WORDS + FIXED_WORDS) begin
        block_o[WordW*i+:WordW] = WordW'(i + 1);
      end else begin
        block_o[WordW*i+:WordW] = '0;
      end
    end
  end

endmodule
