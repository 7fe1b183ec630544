// Tag pipeline pointer RAM

module zf_tag_pipe_ptr_ram
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,

    input logic         en,
    input logic         we,
    input zf_tag_id_t   addr,
    input zf_seg_ptrs_t wdata,

    output zf_seg_ptrs_t                      rdata,
    output zf_seg_ptrs_t                      raw,
    output logic         [SEGS_PER_BLOCK-1:0] single,
    output logic         [SEGS_PER_BLOCK-1:0] double,
    output logic         [SEGS_PER_BLOCK-1:0] clean
);

  logic [PTR_WORD_W-1:0] wr_word;
  logic [PTR_WORD_W-1:0] rd_word;
  logic [PTR_WORD_W-1:0] raw_code;

  for (genvar k = 0; k < SEGS_PER_BLOCK; k++) begin : g_ptr
    zf_secded_enc #(
        .DATA_W(SEG_PTR_W)
    ) u_enc (
        .data_i(wdata[k]),
        .code_o(wr_word[k*PTR_CODE_W+:PTR_CODE_W])
    );

    zf_secded_dec #(
        .DATA_W(SEG_PTR_W)
    ) u_dec (
        .code_i        (rd_word[k*PTR_CODE_W+:PTR_CODE_W]),
        .data_o        (rdata[k]),
        .single_error_o(single[k]),
        .double_error_o(double[k])
    );

    // Stored pointer before correction, for users that take only error-free words
    assign raw[k] = rd_word[k*PTR_CODE_W+:SEG_PTR_W];

    // Compare the stored check bits with those of the stored pointer, which is a zero syndrome.
    // This is shallower than the decoder's error flags, so the fast hit's command valid takes it.
    zf_secded_enc #(
        .DATA_W(SEG_PTR_W)
    ) u_check (
        .data_i(raw[k]),
        .code_o(raw_code[k*PTR_CODE_W+:PTR_CODE_W])
    );

    assign clean[k] = raw_code[k*PTR_CODE_W+:PTR_CODE_W] == rd_word[k*PTR_CODE_W+:PTR_CODE_W];
  end

  zf_ram_sp #(
      .DEPTH(NUM_TAG_IDS),
      .WIDTH(PTR_WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wr_word),
      .rdata(rd_word)
  );

endmodule
