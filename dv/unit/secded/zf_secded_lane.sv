// Exhaustive error patterns on one SECDED width

module zf_secded_lane #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned EXPECTED_CODE_W = 72,
    parameter int unsigned SINGLE_WORDS = 200,
    parameter int unsigned DOUBLE_WORDS = 12,
    parameter logic [63:0] SEED = 64'h1
) (
    output logic done,
    output logic passed
);

  localparam int unsigned CODE_W = DATA_W + zf_pkg::secded_chk_w(DATA_W);

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] error_mask;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              single_error;
  logic              double_error;

  zf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  assign received = code ^ error_mask;

  zf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i        (received),
      .data_o        (decoded),
      .single_error_o(single_error),
      .double_error_o(double_error)
  );

  logic [63:0] rng;
  int unsigned checks;
  int unsigned errors;

  // Step a xorshift64 generator
  function automatic logic [63:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  // Draw a data word: all zero, all one, alternating, then random
  function automatic logic [DATA_W-1:0] test_word(int unsigned index);
    logic [DATA_W-1:0] word;
    logic [63:0] chunk;
    chunk = '0;
    case (index)
      0: return '0;
      1: return '1;
      2: begin
        for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
          word[bit_index] = bit_index[0];
        end
        return word;
      end
      default: begin
        for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
          if (bit_index % 64 == 0) chunk = next_random();
          word[bit_index] = chunk[bit_index%64];
        end
        return word;
      end
    endcase
  endfunction

  // Apply one error pattern and compare the decoder outputs
  task automatic check(string kind, logic [CODE_W-1:0] mask, logic [DATA_W-1:0] expected_data,
                       logic expected_single, logic expected_double);
    error_mask = mask;
    #1;
    checks++;
    if (decoded !== expected_data || single_error !== expected_single ||
        double_error !== expected_double) begin
      errors++;
      if (errors <= 5) begin
        $display("  width %0d %s: data %h mask %h -> data %h single %b double %b", DATA_W, kind,
                 data, mask, decoded, single_error, double_error);
      end
    end
  endtask

  initial begin
    done = 1'b0;
    passed = 1'b0;
    rng = SEED;
    checks = 0;
    errors = 0;
    data = '0;
    error_mask = '0;

    // Zero data encodes to the zero codeword, which decodes clean
    #1;
    checks++;
    if (code !== '0) begin
      errors++;
      $display("  width %0d: encode(0) = %h", DATA_W, code);
    end
    check("zero codeword", '0, '0, 1'b0, 1'b0);

    // Clean words and every single-bit error
    for (int unsigned word = 0; word < SINGLE_WORDS; word++) begin
      data = test_word(word);
      check("clean", '0, data, 1'b0, 1'b0);
      for (int unsigned position = 0; position < CODE_W; position++) begin
        check("single", CODE_W'(1) << position, data, 1'b1, 1'b0);
      end
    end

    // Every double-bit error leaves the raw data and claims no correction
    for (int unsigned word = 0; word < DOUBLE_WORDS; word++) begin
      logic [CODE_W-1:0] mask;
      data = test_word(word);
      for (int unsigned first = 0; first < CODE_W; first++) begin
        for (int unsigned second = first + 1; second < CODE_W; second++) begin
          mask = (CODE_W'(1) << first) | (CODE_W'(1) << second);
          check("double", mask, data ^ mask[DATA_W-1:0], 1'b0, 1'b1);
        end
      end
    end

    passed = errors == 0 && CODE_W == EXPECTED_CODE_W;
    $display("%s: secded_%0d: (%0d,%0d) code, %0d patterns checked, %0d errors",
             passed ? "PASS" : "FAIL", DATA_W, CODE_W, DATA_W, checks, errors);
    done = 1'b1;
  end

endmodule
