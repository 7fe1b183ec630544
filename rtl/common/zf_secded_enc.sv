// SECDED encoder

module zf_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = zf_pkg::secded_chk_w(DATA_W),
    localparam int unsigned CODE_W = DATA_W + CHK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  if (DATA_W < 1 || DATA_W > zf_secded_pkg::MAX_DATA_W) begin : g_width_check
    $error("DATA_W %0d is outside 1 to %0d", DATA_W, zf_secded_pkg::MAX_DATA_W);
  end

  localparam zf_secded_pkg::rows_t ROWS = zf_secded_pkg::row_masks(
      zf_secded_pkg::data_columns(DATA_W, CHK_W)
  );

  logic [CHK_W-1:0] check;

  // Reduce each row with an XOR tree
  for (genvar row = 0; row < CHK_W; row++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = ROWS[row][DATA_W-1:0];
    assign check[row] = ^(data_i & MASK);
  end

  assign code_o = {check, data_i};

endmodule
