// Metadata cache, 32 sets of 4 SMT lines

module zf_mem_store_mdcache
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         init_done,
    // Tag lookup, result three cycles later
    input  logic         lookup_valid,
    input  zf_line_num_t lookup_line,
    output logic         result_valid,
    output logic         result_hit,
    output zf_md_way_t   result_way,
    output zf_md_way_t   result_victim,
    output zf_md_row_t   result_row,
    output logic         result_corrected,
    output logic         result_damaged,
    // Line read, result two cycles later
    input  logic         data_read,
    input  zf_md_set_t   data_set,
    input  zf_md_way_t   data_way,
    output logic         data_valid,
    output zf_smt_line_t data_line,
    output logic         data_corrected,
    output logic         data_damaged,
    // Tag row write, with the line of one way when write_data is set
    input  logic         write_valid,
    input  logic         write_data,
    input  zf_md_set_t   write_set,
    input  zf_md_way_t   write_way,
    input  zf_md_row_t   write_row,
    input  zf_smt_line_t write_line,
    // Pseudo-LRU update
    input  logic         touch_valid,
    input  zf_md_set_t   touch_set,
    input  zf_md_way_t   touch_way
);

  localparam int unsigned TAG_ROW_W = MD_WAYS * MD_TAG_CODE_W;
  localparam int unsigned DATA_ROW_W = ENTRIES_PER_LINE * MD_ENTRY_CODE_W;
  localparam int unsigned PLRU_W = 3;

  // Tag RAM clear after reset
  logic       init_q;
  zf_md_set_t init_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == MD_SET_W'(MD_SETS - 1)) init_q <= 1'b0;
    end
  end

  assign init_done = !init_q;

  // Tag RAM
  logic                       tag_en;
  logic                       tag_we;
  zf_md_set_t                 tag_addr;
  logic       [TAG_ROW_W-1:0] tag_wdata;
  logic       [TAG_ROW_W-1:0] tag_rdata;
  logic       [TAG_ROW_W-1:0] tag_encoded;

  for (genvar way = 0; way < MD_WAYS; way++) begin : g_tag_enc
    zf_secded_enc #(
        .DATA_W(MD_TAG_ENTRY_W)
    ) u_enc (
        .data_i(write_row[way]),
        .code_o(tag_encoded[way*MD_TAG_CODE_W+:MD_TAG_CODE_W])
    );
  end

  always_comb begin
    tag_en = 1'b0;
    tag_we = 1'b0;
    tag_addr = lookup_line[MD_SET_W-1:0];
    tag_wdata = tag_encoded;
    if (init_q) begin
      tag_en = 1'b1;
      tag_we = 1'b1;
      tag_addr = init_set_q;
      tag_wdata = '0;
    end else if (write_valid) begin
      tag_en   = 1'b1;
      tag_we   = 1'b1;
      tag_addr = write_set;
    end else if (lookup_valid) begin
      tag_en = 1'b1;
    end
  end

  zf_ram_sp #(
      .DEPTH(MD_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .clk  (clk),
      .en   (tag_en),
      .we   (tag_we),
      .addr (tag_addr),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  // Data RAM, one line per word
  logic                      data_en;
  logic                      data_we;
  logic [MD_LINE_ADDR_W-1:0] data_addr;
  logic [    DATA_ROW_W-1:0] data_wdata;
  logic [    DATA_ROW_W-1:0] data_rdata;

  for (genvar entry = 0; entry < ENTRIES_PER_LINE; entry++) begin : g_data_enc
    zf_secded_enc #(
        .DATA_W(SMT_ENTRY_W)
    ) u_enc (
        .data_i(write_line[entry]),
        .code_o(data_wdata[entry*MD_ENTRY_CODE_W+:MD_ENTRY_CODE_W])
    );
  end

  always_comb begin
    data_en   = 1'b0;
    data_we   = 1'b0;
    data_addr = {data_set, data_way};
    if (write_valid && write_data) begin
      data_en   = 1'b1;
      data_we   = 1'b1;
      data_addr = {write_set, write_way};
    end else if (data_read) begin
      data_en = 1'b1;
    end
  end

  zf_ram_sp #(
      .DEPTH(MD_LINES),
      .WIDTH(DATA_ROW_W)
  ) u_data_ram (
      .clk  (clk),
      .en   (data_en),
      .we   (data_we),
      .addr (data_addr),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  // Lookup stage 1: RAM read
  logic         stage1_q;
  zf_line_num_t line1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage1_q <= 1'b0;
    else stage1_q <= lookup_valid && !write_valid && !init_q;
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) line1_q <= lookup_line;
  end

  // Lookup stage 2: correct every way
  zf_md_row_t               row_decoded;
  logic       [MD_WAYS-1:0] row_single;
  logic       [MD_WAYS-1:0] row_double;

  for (genvar way = 0; way < MD_WAYS; way++) begin : g_tag_dec
    zf_secded_dec #(
        .DATA_W(MD_TAG_ENTRY_W)
    ) u_dec (
        .code_i        (tag_rdata[way*MD_TAG_CODE_W+:MD_TAG_CODE_W]),
        .data_o        (row_decoded[way]),
        .single_error_o(row_single[way]),
        .double_error_o(row_double[way])
    );
  end

  logic         stage2_q;
  zf_line_num_t line2_q;
  zf_md_row_t   row2_q;
  logic         single2_q;
  logic         double2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage2_q <= 1'b0;
    else stage2_q <= stage1_q;
  end

  // A damaged way reads as invalid, so its line is dropped when the row is written
  always_ff @(posedge clk) begin
    if (stage1_q) begin
      line2_q   <= line1_q;
      single2_q <= |row_single;
      double2_q <= |row_double;
      for (int unsigned way = 0; way < MD_WAYS; way++) begin
        row2_q[way] <= row_decoded[way];
        if (row_double[way]) row2_q[way] <= '0;
      end
    end
  end

  // Lookup stage 3: compare the ways, pick the victim
  logic       [ PLRU_W-1:0] plru_q     [MD_SETS];
  logic       [MD_WAYS-1:0] way_hit;
  logic       [MD_WAYS-1:0] way_free;
  zf_md_way_t               hit_way;
  zf_md_way_t               victim_way;
  logic       [ PLRU_W-1:0] plru_bits;

  always_comb begin
    plru_bits = plru_q[line2_q[MD_SET_W-1:0]];
    hit_way = '0;
    victim_way = plru_bits[0] ? (plru_bits[2] ? 2'd3 : 2'd2) : (plru_bits[1] ? 2'd1 : 2'd0);
    for (int unsigned way = 0; way < MD_WAYS; way++) begin
      way_hit[way]  = row2_q[way].valid && row2_q[way].tag == line2_q[LINE_NUM_W-1:MD_SET_W];
      way_free[way] = !row2_q[way].valid;
    end
    for (int way = MD_WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = MD_WAY_W'(way);
      if (way_free[way]) victim_way = MD_WAY_W'(way);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) result_valid <= 1'b0;
    else result_valid <= stage2_q;
  end

  always_ff @(posedge clk) begin
    if (stage2_q) begin
      result_hit <= |way_hit;
      result_way <= hit_way;
      result_victim <= victim_way;
      result_row <= row2_q;
      result_corrected <= single2_q;
      result_damaged <= double2_q;
    end
  end

  // Pseudo-LRU bits point away from the way last used
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned set = 0; set < MD_SETS; set++) plru_q[set] <= '0;
    end else if (touch_valid) begin
      unique case (touch_way)
        2'd0: plru_q[touch_set] <= {plru_q[touch_set][2], 2'b11};
        2'd1: plru_q[touch_set] <= {plru_q[touch_set][2], 2'b01};
        2'd2: plru_q[touch_set] <= {1'b1, plru_q[touch_set][1], 1'b0};
        default: plru_q[touch_set] <= {1'b0, plru_q[touch_set][1], 1'b0};
      endcase
    end
  end

  // Line read: correct every entry
  logic                                data1_q;
  zf_smt_line_t                        line_decoded;
  logic         [ENTRIES_PER_LINE-1:0] entry_single;
  logic         [ENTRIES_PER_LINE-1:0] entry_double;

  for (genvar entry = 0; entry < ENTRIES_PER_LINE; entry++) begin : g_data_dec
    zf_secded_dec #(
        .DATA_W(SMT_ENTRY_W)
    ) u_dec (
        .code_i        (data_rdata[entry*MD_ENTRY_CODE_W+:MD_ENTRY_CODE_W]),
        .data_o        (line_decoded[entry]),
        .single_error_o(entry_single[entry]),
        .double_error_o(entry_double[entry])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data1_q <= 1'b0;
      data_valid <= 1'b0;
    end else begin
      data1_q <= data_read && !(write_valid && write_data);
      data_valid <= data1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data1_q) begin
      data_line <= line_decoded;
      data_corrected <= |entry_single;
      data_damaged <= |entry_double;
    end
  end

endmodule
