// Data-array port lane

module zf_data_array_lane
  import zf_pkg::*;
#(
    parameter  int unsigned RSP_DEPTH  = 5,
    localparam int unsigned CODE_W     = ECC_WORD_W + DATA_CHK_W,
    localparam int unsigned WORDS      = ECC_WORDS_PER_SEG,
    localparam int unsigned CODE_ROW_W = WORDS * CODE_W,
    localparam int unsigned STROBES    = ECC_WORD_W / 8,
    localparam int unsigned COUNT_W    = $clog2(RSP_DEPTH + 1),
    localparam int unsigned FLAG_SUM_W = $clog2(WORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Command channel
    input  logic          cmd_valid,
    input  zf_data_cmd_t  cmd,
    input  logic          accepted,
    output logic          request,
    output logic          request_write,
    output logic          request_merge,
    output zf_seg_data_t  request_data,
    output zf_ecc_flags_t request_poison,

    // Read data of every bank
    input logic [DATA_BANKS-1:0][CODE_ROW_W-1:0] bank_rdata,

    // Merged row of a masked write
    output logic                       merge_valid,
    output logic          [BANK_W-1:0] merge_bank,
    output zf_seg_data_t               merge_data,
    output zf_ecc_flags_t              merge_poison,

    // Response channel
    output logic         rsp_valid,
    input  logic         rsp_ready,
    output zf_data_rsp_t rsp,

    // Events and state
    output logic                  read_issued,
    output logic                  read_done,
    output logic                  corrected_valid,
    output logic [FLAG_SUM_W-1:0] corrected_count,
    output logic [   COUNT_W-1:0] credit,
    output logic                  busy
);

  typedef struct packed {
    logic              read;
    logic              merge;
    logic [BANK_W-1:0] bank;
    zf_data_id_t       id;
  } stage_t;

  typedef struct packed {
    zf_seg_mask_t  mask;
    zf_ecc_flags_t poison;
    zf_seg_data_t  data;
  } merge_t;

  logic                           acc_valid_q;
  stage_t                         acc_q;
  merge_t                         acc_merge_q;
  logic                           rd_valid_q;
  stage_t                         rd_q;
  merge_t                         rd_merge_q;
  logic                           chk_valid_q;
  stage_t                         chk_q;
  merge_t                         chk_merge_q;
  logic          [CODE_ROW_W-1:0] chk_raw_q;
  logic                           wb_valid_q;
  logic          [    BANK_W-1:0] wb_bank_q;
  zf_ecc_flags_t                  wb_poison_q;
  zf_seg_data_t                   wb_data_q;

  logic          [   COUNT_W-1:0] credit_q;
  logic                           has_credit_q;
  logic                           read_issued_q;
  logic                           read_done_q;
  logic                           corrected_valid_q;
  logic          [FLAG_SUM_W-1:0] corrected_count_q;

  logic                           acc_clk;
  logic                           rd_clk;
  logic                           chk_clk;
  logic                           wb_clk;

  logic                           full_write;
  zf_seg_data_t                   chk_data;
  zf_ecc_flags_t                  chk_single;
  zf_ecc_flags_t                  chk_double;
  zf_ecc_flags_t                  word_whole;
  zf_ecc_flags_t                  corrected;
  zf_ecc_flags_t                  uncorrectable;
  zf_seg_data_t                   merged;
  zf_ecc_flags_t                  merged_poison;
  logic          [FLAG_SUM_W-1:0] corrected_sum;
  zf_data_rsp_t                   push_rsp;
  logic                           pop;
  logic          [   COUNT_W-1:0] fifo_count;

  // Classify the command
  assign full_write = cmd.write && (&cmd.mask);
  assign request = rst_n && cmd_valid && has_credit_q;
  assign request_write = cmd.write;
  assign request_merge = cmd.write && !full_write;

  // Pass the write data on unencoded. The bank encodes it after its write
  // data register, which keeps the encoder off the arbitration path.
  assign request_data = cmd.data;
  assign request_poison = cmd.poison;

  // Advance the stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      rd_valid_q  <= 1'b0;
      chk_valid_q <= 1'b0;
      wb_valid_q  <= 1'b0;
    end else begin
      acc_valid_q <= accepted;
      rd_valid_q  <= acc_valid_q;
      chk_valid_q <= rd_valid_q;
      wb_valid_q  <= chk_valid_q && chk_q.merge;
    end
  end

  // Gate each stage's registers, which load only when the stage takes a
  // command. The access stage opens its gate for any offered command, so that
  // the gate enable does not wait for the bank arbitration.
  zf_clock_gate u_acc_gate (
      .clk_i        (clk),
      .enable_i     (cmd_valid),
      .test_enable_i(1'b0),
      .clk_o        (acc_clk)
  );

  // Hold the command while the bank reads
  always_ff @(posedge acc_clk) begin
    if (accepted) begin
      acc_q.read  <= !cmd.write;
      acc_q.merge <= request_merge;
      acc_q.bank  <= cmd.ptr.bank;
      acc_q.id    <= cmd.id;
    end
    if (accepted && request_merge)
      acc_merge_q <= '{mask: cmd.mask, poison: cmd.poison, data: cmd.data};
  end

  // Gate the read stage
  zf_clock_gate u_rd_gate (
      .clk_i        (clk),
      .enable_i     (acc_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (rd_clk)
  );

  // Pass the command to the read stage
  always_ff @(posedge rd_clk) begin
    if (acc_valid_q) rd_q <= acc_q;
    if (acc_valid_q && acc_q.merge) rd_merge_q <= acc_merge_q;
  end

  // Gate the check stage
  zf_clock_gate u_chk_gate (
      .clk_i        (clk),
      .enable_i     (rd_valid_q),
      .test_enable_i(1'b0),
      .clk_o        (chk_clk)
  );

  // Capture the row of the addressed bank
  always_ff @(posedge chk_clk) begin
    if (rd_valid_q) chk_q <= rd_q;
    if (rd_valid_q && rd_q.merge) chk_merge_q <= rd_merge_q;
    if (rd_valid_q && (rd_q.read || rd_q.merge)) chk_raw_q <= bank_rdata[rd_q.bank];
  end

  // Correct every word and merge the strobed bytes
  for (genvar word = 0; word < WORDS; word++) begin : g_check
    logic [ECC_WORD_W-1:0] fixed;

    zf_secded_dec #(
        .DATA_W(ECC_WORD_W)
    ) u_dec (
        .code_i        (chk_raw_q[word*CODE_W+:CODE_W]),
        .data_o        (fixed),
        .single_error_o(chk_single[word]),
        .double_error_o(chk_double[word])
    );

    assign chk_data[word*ECC_WORD_W+:ECC_WORD_W] = fixed;
    assign word_whole[word] = &chk_merge_q.mask[word*STROBES+:STROBES];

    for (genvar byte_index = 0; byte_index < STROBES; byte_index++) begin : g_byte
      localparam int unsigned LSB = (word * STROBES + byte_index) * 8;
      assign merged[LSB+:8] = chk_merge_q.mask[word*STROBES+byte_index] ?
          chk_merge_q.data[LSB+:8] : fixed[byte_index*8+:8];
    end
  end

  // Flag only the words whose stored bytes a masked write keeps
  always_comb begin
    if (chk_q.merge) begin
      corrected = chk_single & ~word_whole;
      uncorrectable = chk_double & ~word_whole;
    end else if (chk_q.read) begin
      corrected = chk_single;
      uncorrectable = chk_double;
    end else begin
      corrected = '0;
      uncorrectable = '0;
    end
  end

  // Poison a damaged word unless it is rewritten whole, so that it stays uncorrectable
  assign merged_poison = chk_merge_q.poison | uncorrectable;

  // Gate the merged row
  zf_clock_gate u_wb_gate (
      .clk_i        (clk),
      .enable_i     (chk_valid_q && chk_q.merge),
      .test_enable_i(1'b0),
      .clk_o        (wb_clk)
  );

  // Register the merged row
  always_ff @(posedge wb_clk) begin
    if (chk_valid_q && chk_q.merge) begin
      wb_bank_q   <= chk_q.bank;
      wb_data_q   <= merged;
      wb_poison_q <= merged_poison;
    end
  end

  // Hand the merged row to its bank, which encodes it
  assign merge_data = wb_data_q;
  assign merge_poison = wb_poison_q;

  assign merge_valid = wb_valid_q;
  assign merge_bank = wb_bank_q;

  // Queue the response
  assign push_rsp.write = !chk_q.read;
  assign push_rsp.data = chk_q.read ? chk_data : '0;
  assign push_rsp.corrected = corrected;
  assign push_rsp.uncorrectable = uncorrectable;
  assign push_rsp.id = chk_q.id;

  zf_data_array_rsp_fifo #(
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (chk_valid_q),
      .push_rsp (push_rsp),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp      (rsp),
      .count    (fifo_count)
  );

  assign pop = rsp_valid && rsp_ready;

  // Count corrected words
  always_comb begin
    corrected_sum = '0;
    for (int unsigned word = 0; word < WORDS; word++) begin
      corrected_sum += FLAG_SUM_W'(corrected[word]);
    end
  end

  // Reserve a FIFO entry for every command in flight. A flag beside the count
  // tells whether an entry is left, so the request does not wait for a compare.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q          <= COUNT_W'(RSP_DEPTH);
      has_credit_q      <= 1'b1;
      read_issued_q     <= 1'b0;
      read_done_q       <= 1'b0;
      corrected_valid_q <= 1'b0;
    end else begin
      if (accepted && !pop) begin
        credit_q     <= credit_q - COUNT_W'(1);
        has_credit_q <= credit_q != COUNT_W'(1);
      end else if (pop && !accepted) begin
        credit_q     <= credit_q + COUNT_W'(1);
        has_credit_q <= 1'b1;
      end
      read_issued_q     <= accepted && !cmd.write;
      read_done_q       <= pop && !rsp.write;
      corrected_valid_q <= chk_valid_q && (corrected != '0);
    end
  end

  // Load the count only with a corrected word
  always_ff @(posedge clk) begin
    if (chk_valid_q && (corrected != '0)) corrected_count_q <= corrected_sum;
  end

  assign read_issued = read_issued_q;
  assign read_done = read_done_q;
  assign corrected_valid = corrected_valid_q;
  assign corrected_count = corrected_count_q;
  assign credit = credit_q;
  assign busy = acc_valid_q || rd_valid_q || chk_valid_q || wb_valid_q || (fifo_count != '0);

endmodule
