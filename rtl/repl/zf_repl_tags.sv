// Replacement tag store

module zf_repl_tags
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    localparam int unsigned CHK_W   = secded_chk_w(TAG_W),
    localparam int unsigned CODE_W  = TAG_W + CHK_W,
    localparam int unsigned HALVES  = 2,
    localparam int unsigned OUTPUTS = 4,
    localparam int unsigned OUT_W   = $clog2(OUTPUTS + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    // Tag bits of an inserted or replaced block
    input  logic                         write_valid,
    input  zf_tag_id_t                   write_id,
    input  zf_tag_t                      write_tag,
    // Victim read, answered in the next cycle
    input  logic                         search_step,
    input  logic                         pick,
    input  zf_tag_id_t                   pick_id,
    output zf_tag_t                      victim_tag,
    // Two oldest entries of the sequencer's offer queue
    input  logic          [         1:0] head_valid,
    input  zf_repl_move_t [         1:0] head,
    output logic          [         1:0] head_pop,
    // Offers with their tag bits
    output logic                         offer_valid,
    input  logic                         offer_ready,
    output zf_offer_t                    offer,
    // Damaged words
    output logic          [ERRORS_W-1:0] corrected,
    output logic          [ERRORS_W-1:0] uncorrectable,
    output logic          [         2:0] damaged_words,
    output zf_tag_id_t    [         2:0] damaged_ids,
    output logic                         empty
);

  typedef logic [TAG_ID_W-2:0] half_addr_t;

  logic          [ HALVES-1:0]             read_en;
  half_addr_t    [ HALVES-1:0]             read_addr;
  logic          [ HALVES-1:0]             victim_half;
  logic          [ HALVES-1:0]             write_half;
  logic          [ CODE_W-1:0]             write_code;
  logic          [ HALVES-1:0][CODE_W-1:0] read_code;
  zf_tag_t       [ HALVES-1:0]             decoded;
  logic          [ HALVES-1:0]             single;
  logic          [ HALVES-1:0]             double;
  logic          [  OUT_W-1:0]             reads_waiting;

  // Reads in flight
  logic                                    victim_read_q;
  logic                                    victim_half_q;
  zf_tag_id_t                              victim_id_q;
  logic          [        1:0]             offer_read_q;
  zf_repl_move_t [        1:0]             read_offer_q;

  // Offers with their tag bits, oldest first
  zf_offer_t     [OUTPUTS-1:0]             out_q;
  logic          [  OUT_W-1:0]             out_count_q;
  logic                                    out_pop;
  logic                                    out_clk;

  // Split the tag bits into two RAMs by the low bit of the tag ID. The victim
  // read takes its half in a search step, and the two oldest offers read the
  // halves left over in order, because the offers of a tick and a victim
  // together outrun one read port.
  assign out_pop = offer_valid && offer_ready;
  assign reads_waiting = out_count_q + OUT_W'(offer_read_q[0]) + OUT_W'(offer_read_q[1]);
  assign head_pop[0] = head_valid[0] && !(search_step && head[0].tag_id[0] == pick_id[0]) &&
      reads_waiting < OUT_W'(OUTPUTS);
  assign head_pop[1] = head_pop[0] && head_valid[1] && !search_step &&
      head[1].tag_id[0] != head[0].tag_id[0] && reads_waiting + OUT_W'(1) < OUT_W'(OUTPUTS);

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    assign victim_half[half] = search_step && pick_id[0] == 1'(half);
    assign write_half[half]  = write_valid && write_id[0] == 1'(half);

    // Read the victim, else the offer that sits in this half
    always_comb begin
      read_en[half]   = pick && pick_id[0] == 1'(half);
      read_addr[half] = pick_id[TAG_ID_W-1:1];
      if (!victim_half[half]) begin
        read_addr[half] = head[0].tag_id[TAG_ID_W-1:1];
        if (head_pop[0] && head[0].tag_id[0] == 1'(half)) read_en[half] = 1'b1;
        if (head_pop[1] && head[1].tag_id[0] == 1'(half)) begin
          read_en[half]   = 1'b1;
          read_addr[half] = head[1].tag_id[TAG_ID_W-1:1];
        end
      end
    end

    zf_ram_1r1w #(
        .DEPTH(NUM_TAG_IDS / HALVES),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_half[half]),
        .wr_addr(write_id[TAG_ID_W-1:1]),
        .wr_data(write_code),
        .rd_en  (read_en[half]),
        .rd_addr(read_addr[half]),
        .rd_data(read_code[half])
    );

    zf_secded_dec #(
        .DATA_W(TAG_W)
    ) u_dec (
        .code_i        (read_code[half]),
        .data_o        (decoded[half]),
        .single_error_o(single[half]),
        .double_error_o(double[half])
    );
  end

  zf_secded_enc #(
      .DATA_W(TAG_W)
  ) u_enc (
      .data_i(write_tag),
      .code_o(write_code)
  );

  // Track the reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      victim_read_q <= 1'b0;
      offer_read_q  <= '0;
    end else begin
      victim_read_q <= pick;
      offer_read_q  <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      victim_half_q <= pick_id[0];
      victim_id_q   <= pick_id;
    end
    if (head_pop[0]) read_offer_q <= head;
  end

  assign victim_tag = decoded[victim_half_q];

  // Queue the offers with their tags
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q - OUT_W'(out_pop) + OUT_W'(offer_read_q[0]) +
          OUT_W'(offer_read_q[1]);
    end
  end

  // Clock the queue only while offers enter or leave
  zf_clock_gate u_out_gate (
      .clk_i        (clk),
      .enable_i     (out_pop || offer_read_q != '0),
      .test_enable_i(1'b0),
      .clk_o        (out_clk)
  );

  always_ff @(posedge out_clk) begin
    logic [OUT_W-1:0] count;
    count = out_count_q;
    if (out_pop) begin
      for (int unsigned entry = 0; entry + 1 < OUTPUTS; entry++) out_q[entry] <= out_q[entry+1];
      count = count - 1'b1;
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (offer_read_q[slot]) begin
        out_q[count].tag_id <= read_offer_q[slot].tag_id;
        out_q[count].tag <= decoded[read_offer_q[slot].tag_id[0]];
        out_q[count].pool <= read_offer_q[slot].pool;
        count = count + 1'b1;
      end
    end
  end

  assign offer_valid = out_count_q != '0;
  assign offer = out_q[0];

  // Count damaged words
  always_comb begin
    corrected = '0;
    uncorrectable = '0;
    for (int slot = 1; slot >= 0; slot--) begin
      if (offer_read_q[slot]) begin
        corrected += ERRORS_W'(single[read_offer_q[slot].tag_id[0]]);
        uncorrectable += ERRORS_W'(double[read_offer_q[slot].tag_id[0]]);
      end
    end
    if (victim_read_q) begin
      corrected += ERRORS_W'(single[victim_half_q]);
      uncorrectable += ERRORS_W'(double[victim_half_q]);
    end
  end

  // Name every damaged word, the victim's first
  always_comb begin
    damaged_words[0] = victim_read_q && double[victim_half_q];
    damaged_ids[0] = victim_id_q;
    for (int slot = 0; slot < 2; slot++) begin
      damaged_words[slot+1] = offer_read_q[slot] && double[read_offer_q[slot].tag_id[0]];
      damaged_ids[slot+1] = read_offer_q[slot].tag_id;
    end
  end

  assign empty = !victim_read_q && offer_read_q == '0 && out_count_q == '0;

endmodule
