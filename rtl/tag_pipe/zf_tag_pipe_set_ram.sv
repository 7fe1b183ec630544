// Tag pipeline set RAM

module zf_tag_pipe_set_ram
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read, row decoded in the next cycle
    input logic    rd_en,
    input zf_set_t rd_set,

    // Write from the write stage
    input logic       wr_en,
    input zf_set_t    wr_set,
    input zf_tp_row_t wr_row,

    // Clear of every bank, one row per cycle
    input logic                 clear_en,
    input logic [SET_ROW_W-1:0] clear_row,

    output zf_tp_row_t            rd_row,
    output logic       [WAYS-1:0] entry_single,
    output logic       [WAYS-1:0] entry_double,
    output logic                  header_single,
    output logic                  header_double
);

  logic [ROW_CODE_W-1:0] wr_code;
  logic [ROW_CODE_W-1:0] bank_rdata[TAG_BANKS];
  logic [ROW_CODE_W-1:0] rd_code;
  logic [TAG_BANK_W-1:0] rd_bank_q;

  // Encode the written row
  for (genvar w = 0; w < WAYS; w++) begin : g_enc_way
    zf_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_enc (
        .data_i(wr_row.way[w]),
        .code_o(wr_code[HEADER_CODE_W+w*ENTRY_CODE_W+:ENTRY_CODE_W])
    );
  end

  zf_secded_enc #(
      .DATA_W(HEADER_W)
  ) u_enc_header (
      .data_i(wr_row.header),
      .code_o(wr_code[HEADER_CODE_W-1:0])
  );

  // Banks by set index bits 1:0
  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank
    logic                 en;
    logic                 we;
    logic [SET_ROW_W-1:0] addr;

    always_comb begin
      en   = 1'b0;
      we   = 1'b0;
      addr = set_row(rd_set);
      if (clear_en) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = clear_row;
      end else if (wr_en && set_bank(wr_set) == TAG_BANK_W'(b)) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = set_row(wr_set);
      end else if (rd_en && set_bank(rd_set) == TAG_BANK_W'(b)) begin
        en = 1'b1;
      end
    end

    zf_ram_sp #(
        .DEPTH(SETS_PER_BANK),
        .WIDTH(ROW_CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(clear_en ? '0 : wr_code),
        .rdata(bank_rdata[b])
    );
  end

  // Select the bank read in the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) rd_bank_q <= '0;
    else if (rd_en) rd_bank_q <= set_bank(rd_set);
  end

  assign rd_code = bank_rdata[rd_bank_q];

  // Decode the read row
  for (genvar w = 0; w < WAYS; w++) begin : g_dec_way
    zf_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_dec (
        .code_i        (rd_code[HEADER_CODE_W+w*ENTRY_CODE_W+:ENTRY_CODE_W]),
        .data_o        (rd_row.way[w]),
        .single_error_o(entry_single[w]),
        .double_error_o(entry_double[w])
    );
  end

  zf_secded_dec #(
      .DATA_W(HEADER_W)
  ) u_dec_header (
      .code_i        (rd_code[HEADER_CODE_W-1:0]),
      .data_o        (rd_row.header),
      .single_error_o(header_single),
      .double_error_o(header_double)
  );

endmodule
