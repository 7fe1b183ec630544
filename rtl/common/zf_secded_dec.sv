// SECDED decoder

module zf_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = zf_pkg::secded_chk_w(DATA_W),
    localparam int unsigned CODE_W = DATA_W + CHK_W
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              single_error_o,
    output logic              double_error_o
);

  if (DATA_W < 1 || DATA_W > zf_secded_pkg::MAX_DATA_W) begin : g_width_check
    $error("DATA_W %0d is outside 1 to %0d", DATA_W, zf_secded_pkg::MAX_DATA_W);
  end

  localparam zf_secded_pkg::matrix_t COLUMNS = zf_secded_pkg::data_columns(DATA_W, CHK_W);
  localparam zf_secded_pkg::rows_t ROWS = zf_secded_pkg::row_masks(COLUMNS);

  logic [DATA_W-1:0] data_raw;
  logic [ CHK_W-1:0] check_raw;
  logic [ CHK_W-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic              check_bit_error;

  assign data_raw  = code_i[DATA_W-1:0];
  assign check_raw = code_i[CODE_W-1:DATA_W];

  // Recompute each check bit against the stored one
  for (genvar row = 0; row < CHK_W; row++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = ROWS[row][DATA_W-1:0];
    assign syndrome[row] = check_raw[row] ^ (^(data_raw & MASK));
  end

  // Match the syndrome against every data column
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_flip
    localparam logic [CHK_W-1:0] COLUMN = COLUMNS[bit_index][CHK_W-1:0];
    assign flip[bit_index] = (syndrome == COLUMN);
  end

  // Match the syndrome against the check-bit columns
  always_comb begin
    check_bit_error = 1'b0;
    for (int unsigned row = 0; row < CHK_W; row++) begin
      check_bit_error |= (syndrome == CHK_W'(1) << row);
    end
  end

  assign data_o = data_raw ^ flip;
  assign single_error_o = (|flip) | check_bit_error;
  assign double_error_o = (|syndrome) & ~single_error_o;

endmodule
