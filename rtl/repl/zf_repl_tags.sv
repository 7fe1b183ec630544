// Replacement tag store

module zf_repl_tags
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    localparam int unsigned CHK_W   = secded_chk_w(TAG_W),
    localparam int unsigned CODE_W  = TAG_W + CHK_W,
    localparam int unsigned OUTPUTS = 3,
    localparam int unsigned OUT_W   = $clog2(OUTPUTS + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    // Tag bits of an inserted or replaced block
    input  logic                    write_valid,
    input  zf_tag_id_t              write_id,
    input  zf_tag_t                 write_tag,
    // Victim read, answered in the next cycle
    input  logic                    search_step,
    input  logic                    pick,
    input  zf_tag_id_t              pick_id,
    output zf_tag_t                 victim_tag,
    // Offer queue head of the sequencer
    input  logic                    head_valid,
    input  zf_repl_move_t           head,
    output logic                    head_pop,
    // Offers with their tag bits
    output logic                    offer_valid,
    input  logic                    offer_ready,
    output zf_offer_t               offer,
    // Damaged words
    output logic                    corrected,
    output logic                    uncorrectable,
    output zf_tag_id_t              damaged_id,
    output logic                    empty
);

  logic                           read_en;
  zf_tag_id_t                     read_id;
  logic       [     CODE_W-1:0]   write_code;
  logic       [     CODE_W-1:0]   read_code;
  zf_tag_t                        decoded;
  logic                           single;
  logic                           double;

  logic                           victim_read_q;
  logic                           offer_read_q;
  zf_tag_id_t                     read_id_q;
  zf_repl_move_t                  read_offer_q;

  zf_offer_t  [    OUTPUTS-1:0]   out_q;
  logic       [      OUT_W-1:0]   out_count_q;
  logic                           out_pop;

  // Give the port to the victim, and to the offers outside search steps
  assign out_pop  = offer_valid && offer_ready;
  assign head_pop = head_valid && !search_step &&
      out_count_q + OUT_W'(offer_read_q) < OUT_W'(OUTPUTS);
  assign read_en  = pick || head_pop;
  assign read_id  = search_step ? pick_id : head.tag_id;

  zf_secded_enc #(
      .DATA_W(TAG_W)
  ) u_enc (
      .data_i(write_tag),
      .code_o(write_code)
  );

  zf_ram_1r1w #(
      .DEPTH(NUM_TAG_IDS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_id),
      .wr_data(write_code),
      .rd_en  (read_en),
      .rd_addr(read_id),
      .rd_data(read_code)
  );

  zf_secded_dec #(
      .DATA_W(TAG_W)
  ) u_dec (
      .code_i        (read_code),
      .data_o        (decoded),
      .single_error_o(single),
      .double_error_o(double)
  );

  // Track the read in flight
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      victim_read_q <= 1'b0;
      offer_read_q  <= 1'b0;
    end else begin
      victim_read_q <= pick;
      offer_read_q  <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) read_id_q <= read_id;
    if (head_pop) read_offer_q <= head;
  end

  assign victim_tag = decoded;

  // Queue the offers with their tags
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_count_q <= '0;
    end else begin
      logic [OUT_W-1:0] count;
      count = out_count_q;
      if (out_pop) begin
        for (int unsigned entry = 0; entry + 1 < OUTPUTS; entry++) out_q[entry] <= out_q[entry+1];
        count = count - 1'b1;
      end
      if (offer_read_q) begin
        out_q[count].tag_id <= read_offer_q.tag_id;
        out_q[count].tag <= decoded;
        out_q[count].pool <= read_offer_q.pool;
        count = count + 1'b1;
      end
      out_count_q <= count;
    end
  end

  assign offer_valid = out_count_q != '0;
  assign offer = out_q[0];

  // Report damaged words
  assign corrected = (victim_read_q || offer_read_q) && single;
  assign uncorrectable = (victim_read_q || offer_read_q) && double;
  assign damaged_id = read_id_q;

  assign empty = !victim_read_q && !offer_read_q && out_count_q == '0;

endmodule
