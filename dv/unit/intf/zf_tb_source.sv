// Random valid/ready source

module zf_tb_source
  import zf_intf_tb_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned SEED  = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  fault_e             fault,
    output logic               valid,
    input  logic               ready,
    output logic   [WIDTH-1:0] payload
);

  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  int unsigned index;
  logic        corrupt;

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

  // Offer the next payload at random, or misbehave while stalled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= 1'b0;
      index   <= 0;
      corrupt <= 1'b0;
    end else if (valid && !ready) begin
      case (fault)
        FAULT_DROP: valid <= 1'b0;
        FAULT_CHANGE: corrupt <= !corrupt;
        FAULT_NONE: ;
        default: ;
      endcase
    end else begin
      if (valid) index <= index + 1;
      valid <= ($urandom % 4) != 0;
    end
  end

  assign payload = pattern(index) ^ WIDTH'(corrupt);

endmodule
