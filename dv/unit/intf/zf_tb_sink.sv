// Random-ready sink with payload check

module zf_tb_sink
  import zf_intf_tb_pkg::*;
#(
    parameter int unsigned WIDTH             = 1,
    parameter int unsigned SEED              = 1,
    parameter bit          READY_NEEDS_VALID = 1'b0,
    parameter bit          ALWAYS_READY      = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    valid,
    output logic                    ready,
    input  logic        [WIDTH-1:0] payload,
    output int unsigned             received,
    output int unsigned             mismatches
);

  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic ready_q;

  // A sink of a channel that cannot stall holds ready high
  assign ready = ALWAYS_READY || ready_q;

  // Cut the last pattern word to the payload width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDTH-1:0] pattern(int unsigned position);
    logic [WORDS*32-1:0] wide;
    for (int unsigned word = 0; word < WORDS; word++) begin
      wide[word*32+:32] = pattern_word(SEED, position, word);
    end
    return wide[WIDTH-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take transfers at random and compare them with the source sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      received <= 0;
      mismatches <= 0;
    end else begin
      // An answering sink raises ready only for a request that is still waiting
      if (READY_NEEDS_VALID) ready_q <= ($urandom % 2) != 0 && valid && !ready_q;
      else ready_q <= ($urandom % 2) != 0;
      if (valid && ready) begin
        received <= received + 1;
        if (payload != pattern(received)) begin
          mismatches <= mismatches + 1;
        end
      end
    end
  end

endmodule
